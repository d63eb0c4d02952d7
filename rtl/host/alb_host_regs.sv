// AXI4-Lite register file and command mailbox of the host unit.
// Each channel takes one transfer at a time, and a write is done once both its
// address and its data are held, whichever came first. A command written to
// CMD is broadcast to the units once the init sweep is over, except the hash
// probe and the CompID write, which are answered here.
module alb_host_regs
  import alb_ptr_pkg::*;
  import alb_host_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned ORDERS = 8192,
    parameter int unsigned INSTRUMENTS = 4096,
    parameter int unsigned PRICE_SCALE = 9,
    parameter int unsigned AXIL_ADDR_W = 16,
    parameter int unsigned RELEASE_ANSWER_CYCLES = 16,
    localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register port
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Command broadcast
    output logic      o_cmd_valid,
    output host_cmd_t o_cmd,
    input  logic      i_rsp_valid,
    input  host_rsp_t i_rsp,

    // Hash probe
    output logic o_hash_valid,
    output logic [1:0] o_hash_table,
    output logic [KEY_W-1:0] o_hash_key,
    input logic i_hash_valid,
    input logic i_hash_refused,
    input logic [1:0][HASH_W-1:0] i_hash,

    // CompIDs of reject reports
    output logic                        o_comp_id_we,
    output logic [       SESSION_W-1:0] o_comp_id_session,
    output logic [16*COMP_ID_CHARS-1:0] o_comp_id,

    // Session and account controls
    output logic [SESSIONS-1:0] o_session_kill,
    output logic [ACCOUNTS-1:0] o_account_kill,
    output logic o_release_valid,
    output logic [SESSION_W-1:0] o_release_session,
    input logic [SESSIONS-1:0] i_session_stopped,
    output logic o_flush_valid,
    output logic [SESSION_W-1:0] o_flush_session,

    // Report settings
    output logic [REASONS-1:0][7:0] o_reject_code,
    output logic [TIME_WORDS*32-1:0] o_sending_time,

    // Counter read
    output logic [COUNTER_INDEX_W-1:0] o_counter_index,
    input  logic [      COUNTER_W-1:0] i_counter_value,

    input  logic i_init_done,
    input  logic i_admin_not_empty,
    output logic o_irq,
    output logic o_copy_enable
);

  localparam int unsigned LOCAL_CMD_LAST = int'(CMD_OUT_SEQ_READ);
  localparam logic [8*PIECE_BYTES-1:0] TIME_AFTER_RESET = fix_text("19700101-00:00:00.000", 21);

  localparam logic [31:0] BUILD_VALUE = {
    4'd0, 4'($clog2(INSTRUMENTS)), 4'd0, 4'($clog2(ORDERS)), 4'd0, 4'(PRICE_SCALE), 8'(SESSIONS)
  };

  typedef enum logic [1:0] {
    MB_IDLE,
    MB_PENDING,
    MB_BROADCAST,
    MB_HASH
  } mailbox_state_e;

  // Write channel
  logic aw_full_r;
  logic [15:2] aw_addr_r;
  logic w_full_r;
  logic [31:0] w_data_r;
  logic [3:0] w_strb_r;
  logic b_valid_r;
  logic b_hold_r;
  logic [$clog2(RELEASE_ANSWER_CYCLES+1)-1:0] b_wait_r;
  logic [1:0] b_resp_r;
  logic [15:0] awaddr_wide;
  logic write_waits;
  logic write_en;
  logic [15:0] waddr;
  logic [31:0] wmask;

  // Read channel
  logic ar_take;
  logic [15:0] araddr_wide;
  logic [15:0] raddr;
  logic r_valid_r;
  logic [31:0] r_data_r;
  logic [31:0] read_word;

  // Registers
  logic control_irq_enable_r;
  logic control_copy_enable_r;
  logic [CMD_INDEX_W-1:0] cmd_index_r;
  logic [CMD_WORDS-1:0][31:0] cmd_data_r;
  logic [CMD_WORDS-1:0][31:0] cmd_rdata_r;
  cmd_status_e cmd_status_r;
  logic [SESSIONS-1:0] session_kill_r;
  logic [ACCOUNTS-1:0] account_kill_r;
  logic [REASONS-1:0][7:0] reject_code_r;
  logic [TIME_WORDS-1:0][31:0] sending_time_r;
  logic [15:0] counter_high_r;
  logic [COUNTER_INDEX_W-1:0] counter_high_index_r;
  logic counter_high_valid_r;
  logic release_valid_r;
  logic flush_valid_r;
  logic [SESSION_W-1:0] release_session_r;
  logic [SESSION_W-1:0] flush_session_r;
  logic irq_r;
  logic [63:0] kill_pair;
  logic [63:0] stopped_pair;
  logic unused_bits;

  // Mailbox
  mailbox_state_e mb_state_r;
  host_cmd_t cmd_r;
  logic cmd_valid_r;
  logic hash_valid_r;
  logic comp_id_we_r;
  logic cmd_start;
  logic cmd_busy;
  logic cmd_local_done;
  cmd_status_e cmd_local_status;

  function automatic logic in_range(input logic [15:0] addr, input logic [15:0] base,
                                    input int unsigned words);
    return (addr >= base) && (32'(addr) < 32'(base) + 4 * words);
  endfunction


  // Write channel
  assign s_axil_awready = i_rst_n && !aw_full_r;
  assign s_axil_wready = i_rst_n && !w_full_r;
  assign s_axil_bvalid = i_rst_n && b_valid_r;
  assign s_axil_bresp = b_resp_r;

  assign awaddr_wide = 16'(s_axil_awaddr);
  assign waddr = {aw_addr_r, 2'b00};
  assign wmask = {{8{w_strb_r[3]}}, {8{w_strb_r[2]}}, {8{w_strb_r[1]}}, {8{w_strb_r[0]}}};

  // Release and flush wait for the init sweep, because the sweep stops every
  // session and clears the parse state
  // Kill bits and releases also wait for a command still in the mailbox, so
  // an op that sees them sees that command as well
  assign write_waits =
      (!i_init_done && ((waddr == REG_SESSION_RELEASE) || (waddr == REG_SESSION_FLUSH))) ||
      (cmd_busy && ((waddr == REG_SESSION_RELEASE) || in_range(waddr, REG_SESSION_KILL, 2) ||
                    in_range(waddr, REG_ACCOUNT_KILL, ACCOUNTS / 32)));
  assign write_en = aw_full_r && w_full_r && !b_valid_r && !b_hold_r && !write_waits;
  assign cmd_busy = (mb_state_r != MB_IDLE);
  assign cmd_start = write_en && (waddr == REG_CMD) && w_strb_r[0] && !cmd_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      b_valid_r <= 1'b0;
      b_hold_r  <= 1'b0;
      b_wait_r  <= '0;
      b_resp_r  <= RESP_OKAY;
      aw_addr_r <= '0;
      w_data_r  <= '0;
      w_strb_r  <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_r <= 1'b1;
        aw_addr_r <= awaddr_wide[15:2];
      end else if (write_en) begin
        aw_full_r <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_full_r <= 1'b1;
        w_data_r <= s_axil_wdata;
        w_strb_r <= s_axil_wstrb;
      end else if (write_en) begin
        w_full_r <= 1'b0;
      end

      // The risk engine applies a release only behind the ops already in
      // flight, so its answer is held until SESSION_STOPPED shows it
      if (write_en) begin
        b_resp_r <= ((waddr == REG_CMD) && cmd_busy) ? RESP_SLVERR : RESP_OKAY;
        if (waddr == REG_SESSION_RELEASE) begin
          b_hold_r <= 1'b1;
          b_wait_r <= ($bits(b_wait_r))'(RELEASE_ANSWER_CYCLES);
        end else begin
          b_valid_r <= 1'b1;
        end
      end else if (b_hold_r) begin
        if (b_wait_r == '0) begin
          b_hold_r  <= 1'b0;
          b_valid_r <= 1'b1;
        end else begin
          b_wait_r <= b_wait_r - 1'b1;
        end
      end else if (s_axil_bready) begin
        b_valid_r <= 1'b0;
      end
    end
  end

  // Read-write registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      control_irq_enable_r <= 1'b0;
      control_copy_enable_r <= 1'b1;
      cmd_index_r <= '0;
      cmd_data_r <= '0;
      session_kill_r <= '0;
      account_kill_r <= '0;
      for (int r = 0; r < REASONS; r++) begin
        reject_code_r[r] <= default_rej_code(reason_e'(r));
      end
      sending_time_r <= TIME_AFTER_RESET[TIME_WORDS*32-1:0];
    end else if (write_en) begin
      if (waddr == REG_CONTROL) begin
        control_irq_enable_r  <= (control_irq_enable_r & ~wmask[0]) | (w_data_r[0] & wmask[0]);
        control_copy_enable_r <= (control_copy_enable_r & ~wmask[1]) | (w_data_r[1] & wmask[1]);
      end

      if (waddr == REG_CMD_INDEX) begin
        cmd_index_r <= (cmd_index_r & ~wmask[15:0]) | (w_data_r[15:0] & wmask[15:0]);
      end

      for (int k = 0; k < CMD_WORDS; k++) begin
        if (waddr == REG_CMD_DATA + 16'(4 * k)) begin
          cmd_data_r[k] <= (cmd_data_r[k] & ~wmask) | (w_data_r & wmask);
        end
      end

      for (int half = 0; half < 2; half++) begin
        if (waddr == REG_SESSION_KILL + 16'(4 * half)) begin
          for (int bit_index = 0; bit_index < 32; bit_index++) begin
            if ((32 * half + bit_index < SESSIONS) && wmask[bit_index]) begin
              session_kill_r[32*half+bit_index] <= w_data_r[bit_index];
            end
          end
        end
      end

      for (int k = 0; k < ACCOUNT_KILL_WORDS; k++) begin
        if (waddr == REG_ACCOUNT_KILL + 16'(4 * k)) begin
          account_kill_r[32*k+:32] <= (account_kill_r[32*k+:32] & ~wmask) | (w_data_r & wmask);
        end
      end

      for (int r = 0; r < REASONS; r++) begin
        if (waddr == REG_REJECT_CODE + 16'(4 * r) && w_strb_r[0]) begin
          reject_code_r[r] <= w_data_r[7:0];
        end
      end

      for (int k = 0; k < TIME_WORDS; k++) begin
        if (waddr == REG_SENDING_TIME + 16'(4 * k)) begin
          sending_time_r[k] <= (sending_time_r[k] & ~wmask) | (w_data_r & wmask);
        end
      end
    end
  end

  // Release and flush pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
      flush_valid_r <= 1'b0;
      release_session_r <= '0;
      flush_session_r <= '0;
    end else begin
      release_valid_r <= write_en && (waddr == REG_SESSION_RELEASE) && w_strb_r[0] &&
          (32'(w_data_r[SESSION_W-1:0]) < SESSIONS);
      flush_valid_r <= write_en && (waddr == REG_SESSION_FLUSH) && w_strb_r[0] &&
          (32'(w_data_r[SESSION_W-1:0]) < SESSIONS);
      if (write_en && (waddr == REG_SESSION_RELEASE)) begin
        release_session_r <= w_data_r[SESSION_W-1:0];
      end
      if (write_en && (waddr == REG_SESSION_FLUSH)) begin
        flush_session_r <= w_data_r[SESSION_W-1:0];
      end
    end
  end

  // Mailbox
  always_comb begin
    cmd_local_done   = 1'b0;
    cmd_local_status = CST_OK;
    if (mb_state_r == MB_PENDING && i_init_done) begin
      case (cmd_r.op)
        CMD_NOP: begin
          cmd_local_done = 1'b1;
        end
        CMD_COMP_ID_WRITE: begin
          cmd_local_done   = 1'b1;
          cmd_local_status = (32'(cmd_r.index) < SESSIONS) ? CST_OK : CST_REFUSED;
        end
        CMD_HASH_PROBE: begin
          cmd_local_done = 1'b0;
        end
        default: begin
          if (32'(cmd_r.op) > LOCAL_CMD_LAST) begin
            cmd_local_done   = 1'b1;
            cmd_local_status = CST_REFUSED;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mb_state_r <= MB_IDLE;
      cmd_valid_r <= 1'b0;
      hash_valid_r <= 1'b0;
      comp_id_we_r <= 1'b0;
      cmd_status_r <= CST_OK;
      cmd_rdata_r <= '0;
      cmd_r <= '0;
    end else begin
      cmd_valid_r  <= 1'b0;
      hash_valid_r <= 1'b0;
      comp_id_we_r <= 1'b0;
      case (mb_state_r)
        MB_IDLE: begin
          if (cmd_start) begin
            mb_state_r <= MB_PENDING;
            cmd_r.op <= cmd_e'(w_data_r[4:0]);
            cmd_r.index <= cmd_index_r;
            cmd_r.data <= cmd_data_r;
          end
        end
        MB_PENDING: begin
          if (i_init_done) begin
            if (cmd_local_done) begin
              mb_state_r   <= MB_IDLE;
              cmd_status_r <= cmd_local_status;
              cmd_rdata_r  <= '0;
              comp_id_we_r <= (cmd_r.op == CMD_COMP_ID_WRITE) && (cmd_local_status == CST_OK);
            end else if (cmd_r.op == CMD_HASH_PROBE) begin
              mb_state_r   <= MB_HASH;
              hash_valid_r <= 1'b1;
            end else begin
              mb_state_r  <= MB_BROADCAST;
              cmd_valid_r <= 1'b1;
            end
          end
        end
        MB_BROADCAST: begin
          if (i_rsp_valid) begin
            mb_state_r   <= MB_IDLE;
            cmd_status_r <= i_rsp.status;
            cmd_rdata_r  <= i_rsp.data;
          end
        end
        MB_HASH: begin
          if (i_hash_valid) begin
            mb_state_r <= MB_IDLE;
            cmd_status_r <= i_hash_refused ? CST_REFUSED : CST_OK;
            cmd_rdata_r <= '0;
            cmd_rdata_r[0] <= 32'(i_hash[0]);
            cmd_rdata_r[1] <= 32'(i_hash[1]);
          end
        end
        default: mb_state_r <= MB_IDLE;
      endcase
    end
  end

  assign o_cmd_valid = cmd_valid_r;
  assign o_cmd = cmd_r;
  assign o_hash_valid = hash_valid_r;
  assign o_hash_table = cmd_r.data[1:0];
  assign o_hash_key = cmd_r.data[32+:KEY_W];
  assign o_comp_id_we = comp_id_we_r;
  assign o_comp_id_session = cmd_r.index[SESSION_W-1:0];
  assign o_comp_id = cmd_r.data[0+:16*COMP_ID_CHARS];

  // Read channel
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign araddr_wide = 16'(s_axil_araddr);
  assign raddr = {araddr_wide[15:2], 2'b00};
  assign o_counter_index = COUNTER_INDEX_W'(raddr[15:3]);

  assign unused_bits = ^{awaddr_wide[1:0], araddr_wide[1:0]};
  assign kill_pair = 64'(session_kill_r);
  assign stopped_pair = 64'(i_session_stopped);

  always_comb begin
    read_word = '0;
    if (raddr == REG_ID) read_word = ID_VALUE;
    if (raddr == REG_BUILD) read_word = BUILD_VALUE;
    if (raddr == REG_CONTROL) read_word = {30'd0, control_copy_enable_r, control_irq_enable_r};
    if (raddr == REG_STATUS) read_word = {29'd0, i_admin_not_empty, cmd_busy, i_init_done};
    if (raddr == REG_CMD_INDEX) read_word = 32'(cmd_index_r);
    if (raddr == REG_CMD_RESULT) read_word = {29'd0, cmd_status_r, cmd_busy};
    for (int k = 0; k < CMD_WORDS; k++) begin
      if (raddr == REG_CMD_DATA + 16'(4 * k)) read_word = cmd_data_r[k];
      if (raddr == REG_CMD_RDATA + 16'(4 * k)) read_word = cmd_rdata_r[k];
    end
    if (raddr == REG_SESSION_KILL) read_word = kill_pair[31:0];
    if (raddr == REG_SESSION_KILL + 16'd4) read_word = kill_pair[63:32];
    if (raddr == REG_SESSION_STOPPED) read_word = stopped_pair[31:0];
    if (raddr == REG_SESSION_STOPPED + 16'd4) read_word = stopped_pair[63:32];
    for (int k = 0; k < ACCOUNT_KILL_WORDS; k++) begin
      if (raddr == REG_ACCOUNT_KILL + 16'(4 * k)) read_word = account_kill_r[32*k+:32];
    end
    for (int r = 0; r < REASONS; r++) begin
      if (raddr == REG_REJECT_CODE + 16'(4 * r)) read_word = 32'(reject_code_r[r]);
    end
    for (int k = 0; k < TIME_WORDS; k++) begin
      if (raddr == REG_SENDING_TIME + 16'(4 * k)) read_word = sending_time_r[k];
    end
    if (in_range(raddr, REG_COUNTER, 2 * COUNTERS)) begin
      if (raddr[2]) begin
        read_word = (counter_high_valid_r && counter_high_index_r == o_counter_index) ?
            32'(counter_high_r) : 32'(i_counter_value[COUNTER_W-1:32]);
      end else begin
        read_word = i_counter_value[31:0];
      end
    end
  end

  assign s_axil_arready = i_rst_n && !r_valid_r;
  assign s_axil_rvalid  = i_rst_n && r_valid_r;
  assign s_axil_rdata   = r_data_r;
  assign s_axil_rresp   = RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      r_data_r <= '0;
      counter_high_valid_r <= 1'b0;
      counter_high_index_r <= '0;
      counter_high_r <= '0;
    end else begin
      if (ar_take) begin
        r_valid_r <= 1'b1;
        r_data_r  <= read_word;
      end else if (s_axil_rready) begin
        r_valid_r <= 1'b0;
      end

      // A low word read latches its high word
      if (ar_take && in_range(raddr, REG_COUNTER, 2 * COUNTERS) && !raddr[2]) begin
        counter_high_valid_r <= 1'b1;
        counter_high_index_r <= o_counter_index;
        counter_high_r <= i_counter_value[COUNTER_W-1:32];
      end
    end
  end

  // Interrupt
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= control_irq_enable_r && i_admin_not_empty;
    end
  end

  assign o_session_kill = session_kill_r;
  assign o_account_kill = account_kill_r;
  assign o_release_valid = release_valid_r;
  assign o_release_session = release_session_r;
  assign o_flush_valid = flush_valid_r;
  assign o_flush_session = flush_session_r;
  assign o_reject_code = reject_code_r;
  assign o_sending_time = sending_time_r;
  assign o_irq = i_rst_n && irq_r;
  assign o_copy_enable = control_copy_enable_r;

`ifndef SYNTHESIS
  // Mailbox
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> (mb_state_r == MB_BROADCAST))
  else $error("alb_host_regs: answer without a command");

  // AXI4-Lite handshakes
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s_axil_awvalid && !s_axil_awready) |=> (s_axil_awvalid && $stable(
      s_axil_awaddr
  )))
  else $error("alb_host_regs: write address changed before it was taken");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s_axil_wvalid && !s_axil_wready) |=> (s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  )))
  else $error("alb_host_regs: write data changed before it was taken");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s_axil_arvalid && !s_axil_arready) |=> (s_axil_arvalid && $stable(
      s_axil_araddr
  )))
  else $error("alb_host_regs: read address changed before it was taken");
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s_axil_bvalid && !s_axil_bready) |=> (s_axil_bvalid && $stable(
      s_axil_bresp
  )))
  else $error("alb_host_regs: write response dropped before it was taken");
  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s_axil_rvalid && !s_axil_rready) |=> (s_axil_rvalid && $stable(
      s_axil_rdata
  )))
  else $error("alb_host_regs: read data dropped before it was taken");
  a_idle_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
                   s_axil_rvalid || o_irq))
  else $error("alb_host_regs: port active in reset");
`endif

endmodule
