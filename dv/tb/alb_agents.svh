// Stream drivers, stream monitors and the register-port host

longint unsigned g_cycle;

class alb_beat;
  bit [63:0] data;
  bit [7:0] keep;
  bit last;
  bit [5:0] user;
  int idle_before;
endclass

// Drives one input stream from a queue of beats
class alb_stream_driver;
  virtual alb_stream_if vif;
  string name;
  alb_beat beats[$];
  alb_beat current;
  int wait_cycles;
  int gap_percent;
  longint accepted;
  longint stalled;
  bit count_stalls;
  // While set, the driver leaves the port to the environment
  bit paused;

  function new(string name, virtual alb_stream_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function void clear();
    beats.delete();
    current = null;
    wait_cycles = 0;
  endfunction

  function bit idle();
    return beats.size() == 0 && current == null;
  endfunction

  // Cut bytes into the beats of one segment, only the tlast beat partial
  function void push_segment(int session, string bytes, int idle_before, bit last = 1);
    for (int i = 0; i < bytes.len(); i += 8) begin
      alb_beat beat = new();
      int n = bytes.len() - i < 8 ? bytes.len() - i : 8;
      beat.data = 0;
      for (int b = 0; b < n; b++) beat.data[8*b+:8] = bytes[i+b];
      beat.keep = 8'((1 << n) - 1);
      beat.last = last && (i + 8 >= bytes.len());
      beat.user = 6'(session);
      beat.idle_before = i == 0 ? idle_before : 0;
      beats.push_back(beat);
    end
  endfunction

  function void push_beat(bit [63:0] data, bit [7:0] keep, bit last, int session,
                          int idle_before = 0);
    alb_beat beat = new();
    beat.data = data;
    beat.keep = keep;
    beat.last = last;
    beat.user = 6'(session);
    beat.idle_before = idle_before;
    beats.push_back(beat);
  endfunction

  task run();
    vif.tvalid = 0;
    vif.tdata  = 0;
    vif.tkeep  = 0;
    vif.tlast  = 0;
    vif.tuser  = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.tvalid && vif.tready) begin
        current = null;
        accepted++;
      end else if (vif.tvalid && count_stalls) begin
        stalled++;
      end
      @(negedge vif.clk);
      if (paused) continue;
      if (current == null && beats.size() > 0) begin
        current = beats.pop_front();
        wait_cycles = current.idle_before;
      end
      if (current != null && wait_cycles > 0) begin
        wait_cycles--;
        vif.tvalid = 0;
      end else if (current != null && !(gap_percent > 0 && $urandom_range(
              99
          ) < gap_percent && !vif.tvalid)) begin
        vif.tvalid = 1;
        vif.tdata  = current.data;
        vif.tkeep  = current.keep;
        vif.tlast  = current.last;
        vif.tuser  = current.user;
      end else begin
        vif.tvalid = 0;
      end
    end
  endtask
endclass

// Accepts an output stream with random backpressure and splits it into messages per session
class alb_output_monitor;
  virtual alb_stream_if vif;
  string name;
  int out;
  int sessions;
  int ready_percent = 100;
  alb_scoreboard sb;
  string buffer[64];
  longint first_cycle[64];
  int message_beats[64];
  int message_cuts[64];
  int last_session;
  bit open_segment;
  int segment_beats;
  bit segment_started_message;
  bit check_quanta;
  // Segments that ended inside each session's message in progress: beats, byte offset in
  // the message, and kind
  int quanta_beats[64][$];
  int quanta_ends[64][$];
  longint quanta_cycles[64][$];
  int quanta_kinds[64][$];
  longint quanta_checked;
  longint quanta_excused;
  longint beats;
  bit interleave_allowed;
  // Session of a segment that ended inside a message, until the next beat shows where it goes
  int split_session = -1;
  int segment_splits;

  function new(string name, int out, virtual alb_stream_if vif, alb_scoreboard sb, int sessions);
    this.name = name;
    this.out = out;
    this.vif = vif;
    this.sb = sb;
    this.sessions = sessions;
    interleave_allowed = out == OUT_EXCHANGE;
    check_quanta = out == OUT_EXCHANGE && $test$plusargs("CHECK_QUANTA");
    reset();
  endfunction

  function void reset();
    foreach (buffer[s]) buffer[s] = "";
    open_segment  = 0;
    segment_beats = 0;
    deferred_session = -1;
    split_session = -1;
    foreach (quanta_beats[s]) forget_quanta(s);
  endfunction

  task run();
    vif.tready = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.tvalid && vif.tready) take_beat();
      @(negedge vif.clk);
      vif.tready = $urandom_range(99) < ready_percent;
    end
  endtask

  function void take_beat();
    int s = vif.tuser;
    int n = 0;
    beats++;
    while (n < 8 && vif.tkeep[n]) n++;
    if (vif.tkeep != 8'((1 << n) - 1) || n == 0 || (n < 8 && !vif.tlast)) begin
      alb_log::check(0, $sformatf("%s: bad tkeep %02x tlast %0d", name, vif.tkeep, vif.tlast));
      return;
    end
    if (s >= sessions) begin
      alb_log::check(0, $sformatf("%s: session %0d out of range", name, s));
      return;
    end
    // A segment may end inside a message only where the port switches session
    if (split_session == s) segment_splits++;
    split_session = -1;
    if (open_segment && s != last_session)
      alb_log::check(0, $sformatf(
                     "%s: session %0d starts inside a segment of session %0d", name, s, last_session
                     ));
    if (!interleave_allowed && s != last_session && buffer[last_session].len() > 0)
      alb_log::check(
          0, $sformatf(
          "%s: session %0d interleaved into a message of session %0d", name, s, last_session));
    last_session = s;
    if (segment_beats == 0) begin
      segment_started_message = buffer[s].len() == 0;
      if (check_quanta) resolve_segment(segment_started_message);
    end
    open_segment = !vif.tlast;
    segment_beats++;
    if (buffer[s].len() == 0) begin
      first_cycle[s] = g_cycle;
      message_beats[s] = 0;
      message_cuts[s] = 0;
    end
    message_beats[s]++;
    if (out == OUT_EXCHANGE) sb.exchange_beat(s, g_cycle, message_beats[s] == 1);
    for (int b = 0; b < n; b++) buffer[s] = {buffer[s], string'(vif.tdata[8*b+:8])};
    split(s, vif.tlast);

    // A lone first beat of an unfinished message cut into every message in progress
    if (vif.tlast && segment_beats == 1 && segment_started_message && buffer[s].len() > 0)
      foreach (buffer[other]) if (other != s && buffer[other].len() > 0) message_cuts[other]++;

    if (vif.tlast) begin
      if (check_quanta) note_segment(s, buffer[s].len() > 0);
      if (buffer[s].len() > 0) split_session = s;
      segment_beats = 0;
    end
  endfunction

  function void final_check();
    alb_log::check(segment_splits == 0, $sformatf(
                   "%s: %0d segments end inside a message that goes on in the next beat",
                   name, segment_splits));
    if (check_quanta)
      $display("%s: quanta checked at %0d segment ends inside a message, %0d more next to a new message's first beat",
               name, quanta_checked, quanta_excused);
  endfunction

  // Exchange-out segments that end inside a message. Each must end where a quantum of 32
  // stored bytes ends, which on the port is 32 bytes a quantum plus what 9 and 34 gained in
  // the quanta so far, so a segment that starts on a quantum holds 4q beats plus the started
  // 8 bytes gained (less the whole 8 bytes lost). A segment that a new message's first beat
  // may have cut, and a cut-in's lone first beat, can end anywhere. The gains are known once
  // the scoreboard has matched the message to the model, so the segments are noted here and
  // checked at its last beat.
  localparam int SEGMENT_STRICT = 0;
  localparam int SEGMENT_UNRESOLVED = 1;
  localparam int SEGMENT_BEFORE_NEW = 2;
  localparam int SEGMENT_CUT_BEAT = 3;
  int deferred_session = -1;

  function void forget_quanta(int s);
    quanta_beats[s].delete();
    quanta_ends[s].delete();
    quanta_cycles[s].delete();
    quanta_kinds[s].delete();
  endfunction

  function void note_segment(int s, bit inside_message);
    if (!inside_message) return;
    quanta_beats[s].push_back(segment_beats);
    quanta_ends[s].push_back(buffer[s].len());
    quanta_cycles[s].push_back(g_cycle);
    if (segment_beats == 1 && segment_started_message) quanta_kinds[s].push_back(SEGMENT_CUT_BEAT);
    else begin
      quanta_kinds[s].push_back(SEGMENT_UNRESOLVED);
      deferred_session = s;
    end
  endfunction

  // At the first beat of the next segment. A segment followed by a new message's first beat
  // may have been cut there.
  function void resolve_segment(bit new_message);
    int last;
    if (deferred_session < 0) return;
    last = quanta_kinds[deferred_session].size() - 1;
    quanta_kinds[deferred_session][last] = new_message ? SEGMENT_BEFORE_NEW : SEGMENT_STRICT;
    deferred_session = -1;
  endfunction

  // Bytes that 9 and 34 gain in each 32-byte stored line. A field's new value counts in the
  // line of its first digit, against the old digits there, and the old digits that spill into
  // the next line are lost there.
  function bit line_gains(string stored, string edited, ref int gains[$]);
    string tags[2] = '{"9", "34"};
    int total = 0;
    gains.delete();
    for (int line = 0; line < (stored.len() + 31) / 32; line++) gains.push_back(0);
    foreach (tags[t]) begin
      int mark = find_text(stored, {string'(SOH), tags[t], "="});
      int first, stop, line, in_line;
      if (mark < 0) continue;
      first = mark + tags[t].len() + 2;
      stop = find_text(stored, string'(SOH), first);
      if (stop < 0) return 0;
      line = first / 32;
      in_line = (stop < (line + 1) * 32 ? stop : (line + 1) * 32) - first;
      gains[line] += field_value(edited, tags[t]).len() - in_line;
      if (stop - first > in_line) gains[line+1] -= stop - first - in_line;
    end
    foreach (gains[line]) total += gains[line];
    return total == edited.len() - stored.len();
  endfunction

  function void check_quanta_of(int s, string stored, string edited);
    int gains[$];
    bit quantum_end[int];
    int gained = 0;
    int left;
    string ends = "";
    if (quanta_beats[s].size() == 0) return;
    if (stored == "" || !line_gains(stored, edited, gains)) begin
      alb_log::check(0, $sformatf(
                     "%s session %0d: quanta not checked, the model has no stored and edited text for a message with %0d segments inside it",
                     name, s, quanta_beats[s].size()));
      forget_quanta(s);
      return;
    end

    // Byte offsets on the port where a quantum ends inside the message
    for (int k = 1; k < gains.size(); k++) begin
      gained += gains[k-1];
      quantum_end[32*k+gained] = 1;
      ends = {ends, ends == "" ? "" : " ", $sformatf("%0d", 32 * k + gained)};
    end

    foreach (quanta_ends[s][i]) begin
      if (quanta_kinds[s][i] != SEGMENT_STRICT) begin
        quanta_excused++;
        continue;
      end
      quanta_checked++;
      left = edited.len() - quanta_ends[s][i];
      alb_log::check(quantum_end.exists(quanta_ends[s][i]), $sformatf(
                     "%s session %0d: segment ends inside a message after %0d beats at byte %0d, %0d %s before its end, off its quanta, and the message ends %0d cycles later (quanta end at bytes %s; %0d stored bytes, 9 and 34 gain %0d)",
                     name, s, quanta_beats[s][i], quanta_ends[s][i], left, left == 1 ? "byte" : "bytes",
                     g_cycle - quanta_cycles[s][i], ends == "" ? "none" : ends, stored.len(),
                     edited.len() - stored.len()));
    end
    forget_quanta(s);
  endfunction

  function void split(int s, bit last);
    int end_mark;
    string text;
    if (buffer[s].len() < 10) return;
    if (buffer[s].substr(0, 9) != {"8=FIX.4.4", string'(SOH)}) begin
      alb_log::check(0, $sformatf(
                     "%s session %0d: stream does not start a message: %s", name, s, show(buffer[s])
                     ));
      buffer[s] = "";
      forget_quanta(s);
      return;
    end
    end_mark = find_text(buffer[s], {string'(SOH), "10="});
    if (end_mark < 0 || buffer[s].len() < end_mark + 8) return;
    text = buffer[s].substr(0, end_mark + 7);
    if (buffer[s].len() != end_mark + 8 || !last)
      alb_log::check(
          0, $sformatf(
          "%s session %0d: message does not end its segment: %s", name, s, show(buffer[s])));
    buffer[s] = buffer[s].len() > end_mark + 8 ?
        buffer[s].substr(end_mark + 8, buffer[s].len() - 1) : "";
    sb.receive(out, s, text, first_cycle[s], message_beats[s], message_cuts[s]);
    if (check_quanta) check_quanta_of(s, sb.matched_stored, sb.matched_edited);
  endfunction
endclass

// Admin queue consumer
class alb_admin_monitor;
  virtual alb_stream_if vif;
  alb_model model;
  int ready_percent = 100;
  alb_scoreboard sb;
  bit in_message;
  bit [63:0] header;
  string text;
  // A record holds zero bytes, which a string drops
  bit [63:0] first_beat;
  int bytes;

  function new(virtual alb_stream_if vif, alb_scoreboard sb);
    this.vif = vif;
    this.sb  = sb;
  endfunction

  function void reset();
    in_message = 0;
    text = "";
  endfunction

  task run();
    vif.tready = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.tvalid && vif.tready) take_beat();
      @(negedge vif.clk);
      vif.tready = $urandom_range(99) < ready_percent;
    end
  endtask

  function void take_beat();
    if (!in_message) begin
      header = vif.tdata;
      text = "";
      bytes = 0;
      in_message = 1;
      if (vif.tlast) alb_log::check(0, "admin: header beat with tlast");
      return;
    end
    if (bytes == 0) first_beat = vif.tdata;
    for (int b = 0; b < 8; b++) begin
      if (!vif.tkeep[b]) continue;
      text = {text, string'(vif.tdata[8*b+:8])};
      bytes++;
    end
    if (vif.tlast) begin
      in_message = 0;
      sb.receive_admin(header[7:0], header[8], header[21:16], header[42:32], text, first_beat,
                       bytes);
      model.admin_used -= model.admin_size(bytes);
    end
  endfunction
endclass

// AXI4-Lite master with one access at a time
class alb_axil_host;
  virtual alb_axil_if vif;
  semaphore lock;
  int timeout_cycles = 2000;

  function new(virtual alb_axil_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  function void idle();
    vif.awvalid = 0;
    vif.awaddr  = 0;
    vif.wvalid  = 0;
    vif.wdata   = 0;
    vif.wstrb   = 0;
    vif.bready  = 0;
    vif.arvalid = 0;
    vif.araddr  = 0;
    vif.rready  = 0;
  endfunction

  task write(int address, bit [31:0] data, output bit [1:0] response);
    bit address_done = 0;
    bit data_done = 0;
    int order = $urandom_range(2);
    int address_delay = order == 2 ? $urandom_range(2, 1) : 0;
    int data_delay = order == 1 ? $urandom_range(2, 1) : 0;
    int waited = 0;
    lock.get();
    while (!(address_done && data_done)) begin
      @(negedge vif.clk);
      vif.awaddr  = 16'(address);
      vif.wdata   = data;
      vif.wstrb   = 4'hf;
      vif.awvalid = !address_done && address_delay == 0;
      vif.wvalid  = !data_done && data_delay == 0;
      vif.bready  = 1;
      if (address_delay > 0) address_delay--;
      if (data_delay > 0) data_delay--;
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) address_done = 1;
      if (vif.wvalid && vif.wready) data_done = 1;
      if (++waited > timeout_cycles) break;
    end
    @(negedge vif.clk);
    vif.awvalid = 0;
    vif.wvalid = 0;
    response = 2'b11;
    while (
    waited++
    <= timeout_cycles) begin
      @(posedge vif.clk);
      if (vif.bvalid) begin
        response = vif.bresp;
        break;
      end
    end
    @(negedge vif.clk);
    vif.bready = 0;
    lock.put();
    alb_log::require(waited <= timeout_cycles, $sformatf("register write 0x%04x hung", address));
  endtask

  task read(int address, output bit [31:0] data, output bit [1:0] response);
    int waited = 0;
    lock.get();
    @(negedge vif.clk);
    vif.araddr  = 16'(address);
    vif.arvalid = 1;
    vif.rready  = 1;
    forever begin
      @(posedge vif.clk);
      if (vif.arready || ++waited > timeout_cycles) break;
    end
    @(negedge vif.clk);
    vif.arvalid = 0;
    data = 0;
    response = 2'b11;
    while (
    waited++
    <= timeout_cycles) begin
      if (vif.rvalid) begin
        data = vif.rdata;
        response = vif.rresp;
        break;
      end
      @(posedge vif.clk);
    end
    @(negedge vif.clk);
    vif.rready = 0;
    lock.put();
    alb_log::require(waited <= timeout_cycles, $sformatf("register read 0x%04x hung", address));
  endtask
endclass

// Client-out copy port: each port takes the beat under its own handshake, neither may be more
// than one beat ahead, and the copy carries exactly the beats of the messages that COPY_ENABLE
// lets through, whole
class alb_copy_monitor;
  virtual alb_stream_if copy_vif;
  virtual alb_stream_if client_vif;
  virtual alb_axil_if axil_vif;
  int ready_percent = 100;
  bit [78:0] client_beats[$];
  bit [78:0] copy_beats[$];
  // Beats of copied messages on each port
  longint client_count;
  longint copy_count;
  longint messages;
  // Cycles in which one port had taken the beat and waited for the other
  longint client_ahead_cycles;
  longint copy_ahead_cycles;

  // COPY_ENABLE as the design samples it, from the cycle that answers a CONTROL write
  bit copy_enable;
  bit [15:0] write_address;
  bit [31:0] write_data;
  bit [3:0] write_strobe;

  // The beat on offer at client out, and its message: inside one, copied or not
  bit client_offered;
  bit client_inside;
  bit client_copied;
  longint copied_messages;
  longint skipped_messages;
  longint skipped_beats;
  // Writes answered inside a client-out message, by the value written
  longint switches_inside[2];

  // Copy beats offered or taken that no copied message owes
  longint stray_offer_cycles;
  longint stray_beats;

  function new(virtual alb_stream_if copy_vif, virtual alb_stream_if client_vif,
               virtual alb_axil_if axil_vif);
    this.copy_vif = copy_vif;
    this.client_vif = client_vif;
    this.axil_vif = axil_vif;
  endfunction

  function void reset();
    client_beats.delete();
    copy_beats.delete();
    client_count = 0;
    copy_count = 0;
    copy_enable = 1;
    client_offered = 0;
    client_inside = 0;
    client_copied = 0;
  endfunction

  function bit [78:0] payload(virtual alb_stream_if vif);
    return {vif.tdata, vif.tkeep, vif.tlast, vif.tuser};
  endfunction

  task run();
    copy_vif.tready = 0;
    forever begin
      @(posedge copy_vif.clk);
      sample();
      @(negedge copy_vif.clk);
      copy_vif.tready = $urandom_range(99) < ready_percent;
    end
  endtask

  // A copied beat that client out has taken or offers, and the copy port has not taken
  function bit copy_owed();
    return client_count > copy_count ||
        (client_count == copy_count && client_offered && client_copied);
  endfunction

  // Nothing copied is outstanding or still to come
  function bit settled();
    return client_count == copy_count && !(client_copied && (client_inside || client_offered));
  endfunction

  function void watch_control();
    if (axil_vif.awvalid && axil_vif.awready) write_address = axil_vif.awaddr;
    if (axil_vif.wvalid && axil_vif.wready) begin
      write_data   = axil_vif.wdata;
      write_strobe = axil_vif.wstrb;
    end
    if (axil_vif.bvalid && axil_vif.bready && write_address == REG_CONTROL && write_strobe[0])
    begin
      if (client_inside) switches_inside[write_data[1]]++;
      copy_enable = write_data[1];
    end
  endfunction

  function void sample();
    watch_control();

    // The bit is sampled when a message's first beat is first offered
    if (client_vif.tvalid && !client_offered) begin
      client_offered = 1;
      if (!client_inside) begin
        client_copied = copy_enable;
        if (client_copied) copied_messages++;
        else skipped_messages++;
      end
    end

    if (client_count > copy_count) begin
      client_ahead_cycles++;
      if (client_vif.tvalid)
        alb_log::check(0, "client out shows a new beat before the copy port took the last one");
    end
    if (copy_count > client_count) begin
      copy_ahead_cycles++;
      if (copy_vif.tvalid)
        alb_log::check(0, "copy port shows a new beat before client out took the last one");
    end
    if (copy_vif.tvalid && copy_count <= client_count && !copy_owed()) stray_offer_cycles++;

    if (copy_vif.tvalid && copy_vif.tready) begin
      if (copy_count <= client_count && !copy_owed()) begin
        stray_beats++;
      end else begin
        copy_beats.push_back(payload(copy_vif));
        copy_count++;
        if (copy_vif.tlast) messages++;
      end
    end
    if (client_vif.tvalid && client_vif.tready) begin
      if (client_copied) begin
        client_beats.push_back(payload(client_vif));
        client_count++;
      end else begin
        skipped_beats++;
      end
      client_offered = 0;
      client_inside  = !client_vif.tlast;
    end

    while (client_beats.size() > 0 && copy_beats.size() > 0) begin
      bit [78:0] client_beat = client_beats.pop_front();
      bit [78:0] copy_beat = copy_beats.pop_front();
      if (client_beat != copy_beat)
        alb_log::check(0, $sformatf(
                       "copy port beat %0d: %016x keep %02x last %0d session %0d, client out %016x keep %02x last %0d session %0d",
                       copy_count - copy_beats.size(),
                       copy_beat[78:15],
                       copy_beat[14:7],
                       copy_beat[6],
                       copy_beat[5:0],
                       client_beat[78:15],
                       client_beat[14:7],
                       client_beat[6],
                       client_beat[5:0]
                       ));
    end
    if (client_count > copy_count + 1 || copy_count > client_count + 1)
      alb_log::check(0, $sformatf(
                     "client out and the copy port are %0d and %0d beats in", client_count, copy_count
                     ));
  endfunction

  function void final_check();
    alb_log::check(client_count == copy_count, $sformatf(
                   "client out took %0d beats of copied messages, the copy port %0d",
                   client_count, copy_count));
    alb_log::check(stray_beats == 0 && stray_offer_cycles == 0, $sformatf(
                   "copy port offered a beat in %0d cycles and carried %0d beats that no copied message owed (%0d client-out messages not copied)",
                   stray_offer_cycles, stray_beats, skipped_messages));
  endfunction
endclass
