// Hold egress: pairs stored messages with decisions, in order, in a small
// pool of slots where the first line of each message is read ahead of its
// decision. Garbled, discarded and overflowed messages free their pages.
// Admin ones wait in their slots, and are copied to the admin port behind a
// header beat, oldest first, or leave a short record there when they were
// abandoned, so pairing never waits for the admin port. A forwarded message
// is offered to the scheduler once its session has nothing open, the oldest
// first, so one busy session holds up no other.
module alb_hold_egress
  import alb_ptr_pkg::*;
  import alb_hold_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter dir_e DIR = DIR_CLIENT,
    parameter int unsigned SLOTS = 8,
    parameter int unsigned DEC_DEPTH = 64,
    parameter int unsigned WQ_COUNT_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stored messages
    input logic i_desc_valid,
    input hold_desc_t i_desc,
    output logic o_desc_pop,
    input logic [WMARK_W-1:0] i_wr_pushed,
    input logic [WQ_COUNT_W-1:0] i_wr_count,

    // Decisions, never held off
    input logic i_dec_valid,
    input decision_t i_dec,

    // Line reads and links
    output logic o_rd_req,
    output logic [LINE_W-1:0] o_rd_line,
    input logic i_rd_grant,
    input logic [LINE_BITS-1:0] i_rd_data,
    output logic [PAGE_W-1:0] o_link_page,
    input logic [PAGE_W-1:0] i_link_next,

    // Forwarded message with its first line, and the scheduler's open sessions
    input logic [SESSIONS-1:0] i_busy,
    input logic [SESSIONS-1:0] i_freeing,
    output logic [SESSIONS-1:0] o_wanted,
    output logic [SESSIONS-1:0] o_follow_valid,
    output logic [TIME_W-1:0] o_follow_deadline[SESSIONS],
    output logic o_new_valid,
    input logic i_new_ready,
    input logic i_offer_keep,
    output hold_desc_t o_new_desc,
    output logic [LINE_BITS-1:0] o_new_line,
    output logic o_new_has_follower,
    output logic [TIME_W-1:0] o_new_deadline,

    // Pages of discarded messages
    output logic o_free_valid,
    input logic i_free_ready,
    output page_chain_t o_free,

    // Admin copies
    output logic o_admin_valid,
    input logic i_admin_ready,
    output logic [DATA_W-1:0] o_admin_data,
    output logic [KEEP_W-1:0] o_admin_keep,
    output logic o_admin_last
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned DEC_COUNT_W = $clog2(DEC_DEPTH + 1);
  localparam int unsigned CTX_W = $clog2(SESSIONS);
  localparam int unsigned RECORD_BYTES = 8;

  // Data beat of an abandoned message's admin record
  typedef struct packed {
    logic [DATA_W-SEQ_W-16-1:0] zero;
    logic [15:0] msg_type;
    logic [SEQ_W-1:0] seq;
  } record_beat_t;

  typedef enum logic [2:0] {
    SLOT_DECIDE,
    SLOT_ADMIN,
    SLOT_ADMIN_FREE,
    SLOT_FORWARD
  } slot_state_e;

  typedef enum logic [1:0] {
    ADM_IDLE,
    ADM_HEADER,
    ADM_DATA
  } admin_state_e;

  typedef enum logic [1:0] {
    BUF_EMPTY,
    BUF_PENDING,
    BUF_FULL
  } buf_e;

  // Slots, their age order and the order in which they meet decisions
  logic [SLOTS-1:0] slot_valid_r;
  slot_state_e slot_state_r[SLOTS];
  logic [SLOTS-1:0] slot_forward_r;
  logic [SLOTS-1:0] slot_record_r;
  admin_cause_e slot_cause_r[SLOTS];
  hold_desc_t slot_desc_r[SLOTS];
  logic [LINE_BITS-1:0] slot_line_r[SLOTS];
  logic [SLOTS-1:0] older_r[SLOTS];
  logic [SLOTS-1:0] same_session_r[SLOTS];
  logic fill_pending_r;
  logic [SLOT_W-1:0] fill_slot_r;
  logic pair_empty;
  logic pair_full;
  logic [SLOT_W-1:0] pair_slot;
  logic [$clog2(SLOTS+1)-1:0] unused_pair_count;

  // Decision queue
  logic dec_empty;
  logic dec_full;
  decision_t dec_queued;
  decision_t dec_head;
  logic dec_push;
  logic dec_pop;
  logic dec_bypass;
  logic [DEC_COUNT_W-1:0] unused_dec_count;

  // Admin copy
  admin_state_e adm_state_r;
  logic [SLOT_W-1:0] adm_slot_r;
  logic [SESSION_W-1:0] adm_session_r;
  logic [MSG_LEN_W-1:0] adm_length_r;
  admin_cause_e adm_cause_r;
  buf_e adm_buf_r;
  logic [LINE_BITS-1:0] adm_line_r;
  logic [1:0] adm_index_r;
  logic [MSG_LEN_W-1:0] adm_remaining_r;
  logic [PAGE_W-1:0] adm_page_r;
  logic adm_line_bit_r;
  logic adm_out_valid_r;
  logic [DATA_W-1:0] adm_out_data_r;
  logic [KEEP_W-1:0] adm_out_keep_r;
  logic adm_out_last_r;

  logic free_valid_r;
  page_chain_t free_r;

  // Fill
  logic [WMARK_W-1:0] since_mark;
  logic writes_done;
  logic fill_needs_line;
  logic fill_ok;
  logic slot_free_any;
  logic [SLOT_W-1:0] slot_free_index;
  logic prefetch_req;
  logic prefetch_go;
  logic admin_req;
  logic admin_go;
  logic fill;

  // Pairing
  hold_desc_t pair;
  logic pair_record;
  record_beat_t record_beat;
  logic pair_has_dec;
  action_e action;
  logic free_slot_ok;
  logic pair_done;
  logic pair_free;
  logic pair_forward;
  logic pair_admin;
  logic [SLOTS-1:0] admin_waiting;
  logic admin_pick_any;
  logic [SLOT_W-1:0] admin_pick;
  logic admin_start;
  logic [MSG_LEN_W-1:0] admin_length;
  logic admin_finish;
  logic admin_free_any;
  logic [SLOT_W-1:0] admin_free_index;
  logic admin_free_go;
  logic unused_pair;

  // Offer to the scheduler
  logic [SLOTS-1:0] pending;
  logic pair_blocked;
  logic pair_fill_pending;
  logic pair_offer;
  logic [SLOT_W-1:0] offer_slot;
  logic [SLOT_W-1:0] offer_kept_r;
  logic [SESSIONS-1:0] busy_seen_r;
  logic [SLOTS-1:0] busy_now;
  logic [SLOTS-1:0] eligible;
  logic [SLOTS-1:0] offer_onehot;
  logic [SLOT_W-1:0] offer_index;
  logic offer_taken;

  // Slots that may still be forwarded, for the followers
  logic [SLOTS-1:0] waiting;

  logic adm_can_load;
  logic adm_emit;
  logic adm_last_beat;

  // The first line of a message is read only after its writes have left the queue
  assign since_mark = i_wr_pushed - i_desc.wmark;
  assign writes_done = (since_mark >= WMARK_W'(i_wr_count));
  assign fill_needs_line = !i_desc.garbled && !i_desc.overflow && (i_desc.pages != '0);

  always_comb begin
    slot_free_any   = 1'b0;
    slot_free_index = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (!slot_valid_r[i]) begin
        slot_free_any   = 1'b1;
        slot_free_index = SLOT_W'(i);
      end
    end
  end

  assign fill_ok = i_desc_valid && writes_done && !fill_pending_r && slot_free_any && !pair_full;
  assign prefetch_req = fill_ok && fill_needs_line;
  assign fill = fill_ok && (!fill_needs_line || prefetch_go);
  assign o_desc_pop = fill;

  // Admin reads go first, then prefetches
  assign admin_req = (adm_state_r != ADM_IDLE) && (adm_buf_r == BUF_EMPTY)
      && (adm_remaining_r != '0);
  assign o_rd_req = admin_req || prefetch_req;
  assign o_rd_line = admin_req ? {adm_page_r, adm_line_bit_r} : {i_desc.first_page, 1'b0};
  assign admin_go = admin_req && i_rd_grant;
  assign prefetch_go = !admin_req && prefetch_req && i_rd_grant;
  assign o_link_page = adm_page_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_pending_r <= 1'b0;
      fill_slot_r    <= '0;
    end else begin
      fill_pending_r <= prefetch_go;
      if (prefetch_go) begin
        fill_slot_r <= slot_free_index;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill) begin
      slot_desc_r[slot_free_index] <= i_desc;
    end
    if (fill_pending_r) begin
      slot_line_r[fill_slot_r] <= i_rd_data;
    end

    // A forwarded client D or G takes its session epoch to the RefSeqNum map
    if (pair_done) begin
      slot_desc_r[pair_slot].marks.epoch <= dec_head.epoch;
    end

    // An abandoned message has no line, so its slot keeps the record beat
    if (pair_done && pair_admin) begin
      slot_cause_r[pair_slot] <= pair_record ? ADM_ABANDONED : dec_head.cause;
      if (pair_record) slot_line_r[pair_slot] <= LINE_BITS'(record_beat);
    end
  end

  // Slots meet decisions in fill order
  alb_fifo #(
      .DEPTH(SLOTS),
      .WIDTH(SLOT_W)
  ) u_pair_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fill),
      .i_data (slot_free_index),
      .o_full (pair_full),
      .i_pop  (pair_done),
      .o_data (pair_slot),
      .o_empty(pair_empty),
      .o_count(unused_pair_count)
  );

  // Decision queue
  alb_fifo #(
      .DEPTH(DEC_DEPTH),
      .WIDTH($bits(decision_t))
  ) u_dec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dec_push),
      .i_data (i_dec),
      .o_full (dec_full),
      .i_pop  (dec_pop && !dec_bypass),
      .o_data (dec_queued),
      .o_empty(dec_empty),
      .o_count(unused_dec_count)
  );

  // A decision arriving at an empty queue is used in the same cycle
  assign dec_bypass = dec_empty && i_dec_valid;
  assign dec_head = dec_empty ? i_dec : dec_queued;
  assign pair_has_dec = !dec_empty || i_dec_valid;
  assign dec_push = i_dec_valid && !(dec_bypass && dec_pop);

  // Pairing of the oldest undecided slot
  assign pair = slot_desc_r[pair_slot];

  // An abandoned message is never forwarded. Its admin decision writes the
  // record, and any other decision only frees what it holds.
  assign pair_record = pair.overflow && (dec_head.action == ACT_ADMIN);
  assign action = (pair.overflow && !pair_record) ? ACT_DISCARD : dec_head.action;

  always_comb begin
    record_beat          = '0;
    record_beat.seq      = dec_head.seq;
    record_beat.msg_type = dec_head.msg_type_str;
  end
  assign free_slot_ok = (!free_valid_r || i_free_ready) && !admin_free_any;

  always_comb begin
    pair_done    = 1'b0;
    pair_free    = 1'b0;
    pair_forward = 1'b0;
    pair_admin   = 1'b0;
    if (!pair_empty && pair.garbled) begin
      pair_free = (pair.pages != '0);
      pair_done = free_slot_ok || !pair_free;
    end else if (!pair_empty && pair_has_dec) begin
      case (action)
        ACT_FORWARD: begin
          pair_forward = 1'b1;
          pair_done    = 1'b1;
        end
        ACT_ADMIN, ACT_FORWARD_ADMIN: begin
          pair_admin = 1'b1;
          pair_done  = 1'b1;
        end
        default: begin
          pair_free = (pair.pages != '0);
          pair_done = free_slot_ok || !pair_free;
        end
      endcase
    end
  end

  assign dec_pop = pair_done && !pair.garbled;

  // The oldest slot that waits for its admin copy starts once its line is in
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      admin_waiting[i] = slot_valid_r[i] && (slot_state_r[i] == SLOT_ADMIN);
    end
    admin_pick_any = 1'b0;
    admin_pick = '0;
    for (int i = 0; i < SLOTS; i++) begin
      logic oldest;
      oldest = admin_waiting[i];
      for (int j = 0; j < SLOTS; j++) begin
        if (j != i && admin_waiting[j] && older_r[j][i]) oldest = 1'b0;
      end
      if (oldest) begin
        admin_pick_any = 1'b1;
        admin_pick = SLOT_W'(i);
      end
    end
  end

  assign admin_start = (adm_state_r == ADM_IDLE) && admin_pick_any
      && !(fill_pending_r && fill_slot_r == admin_pick);
  assign admin_length = slot_record_r[admin_pick] ? MSG_LEN_W'(RECORD_BYTES)
      : slot_desc_r[admin_pick].length;
  assign unused_pair = ^{pair.marks, pair.wmark, pair.length, pair.deadline};

  // A slot whose admin copy is done and that is not forwarded frees its pages
  always_comb begin
    admin_free_any   = 1'b0;
    admin_free_index = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (slot_valid_r[i] && slot_state_r[i] == SLOT_ADMIN_FREE) begin
        admin_free_any   = 1'b1;
        admin_free_index = SLOT_W'(i);
      end
    end
  end
  assign admin_free_go = admin_free_any && (!free_valid_r || i_free_ready);

  // The offer is chosen from the sessions busy at the start of the cycle, so
  // that the scheduler's busy vector reaches only o_new_valid. The register
  // takes the sessions that the scheduler frees at this edge out, and the
  // session of an offer taken now in, because both are known a cycle ahead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_seen_r <= '0;
    end else begin
      busy_seen_r <= i_busy & ~i_freeing;
      if (offer_taken) busy_seen_r[CTX_W'(o_new_desc.session)] <= 1'b1;
    end
  end

  // Offer: the oldest forwarded slot whose session has nothing open in the
  // scheduler and no older message still waiting
  always_comb begin
    // Slots already decided for forwarding
    for (int i = 0; i < SLOTS; i++) begin
      pending[i] = slot_valid_r[i] && (slot_state_r[i] == SLOT_FORWARD
          || (slot_state_r[i] == SLOT_ADMIN && slot_forward_r[i]));
    end
    for (int i = 0; i < SLOTS; i++) begin
      eligible[i] = slot_valid_r[i] && (slot_state_r[i] == SLOT_FORWARD)
          && !busy_seen_r[CTX_W'(slot_desc_r[i].session)]
          && !(fill_pending_r && fill_slot_r == SLOT_W'(i));
      for (int j = 0; j < SLOTS; j++) begin
        if (j != i && pending[j] && older_r[j][i] && same_session_r[i][j]) begin
          eligible[i] = 1'b0;
        end
      end
    end
    for (int i = 0; i < SLOTS; i++) begin
      offer_onehot[i] = eligible[i];
      for (int j = 0; j < SLOTS; j++) begin
        if (j != i && eligible[j] && older_r[j][i]) offer_onehot[i] = 1'b0;
      end
    end
    offer_index = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (offer_onehot[i]) offer_index = SLOT_W'(i);
    end

    // The slot decided in this cycle is younger than every decided slot, so
    // it goes only when none of them can, and waits behind one of its session
    pair_blocked = busy_seen_r[CTX_W'(pair.session)] || pair_fill_pending;
    for (int j = 0; j < SLOTS; j++) begin
      if (pending[j] && slot_desc_r[j].session == pair.session) pair_blocked = 1'b1;
    end
  end

  assign pair_fill_pending = fill_pending_r && (fill_slot_r == pair_slot);
  assign pair_offer = pair_forward && !pair_blocked && (eligible == '0);

  // The scheduler may have ended a stalled beat's segment for the message on
  // offer, so while it asks the offer stays on that slot. A session that
  // became busy in this cycle withholds the offer. Busy is looked up for
  // every slot beside the choice, to keep it off the slot encode and mux.
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      busy_now[i] = i_busy[CTX_W'(slot_desc_r[i].session)];
    end
  end

  assign o_new_valid = i_offer_keep ? (eligible[offer_kept_r] && !busy_now[offer_kept_r])
      : ((eligible != '0) ? ((offer_onehot & ~busy_now) != '0) : (pair_offer && !busy_now[pair_slot]));
  assign offer_slot = i_offer_keep ? offer_kept_r : ((eligible != '0) ? offer_index : pair_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offer_kept_r <= '0;
    else offer_kept_r <= offer_slot;
  end

  always_comb begin
    o_new_desc = slot_desc_r[offer_slot];
    if (eligible == '0) o_new_desc.marks.epoch = dec_head.epoch;
  end

  assign o_new_line  = slot_line_r[offer_slot];
  assign offer_taken = o_new_valid && i_new_ready;

  // Sessions with a message waiting, decided for forwarding or not decided
  // yet, whose open message the scheduler serves first
  always_comb begin
    o_wanted = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_valid_r[i] && (slot_state_r[i] == SLOT_FORWARD || (slot_state_r[i] == SLOT_DECIDE
          && !slot_desc_r[i].garbled && !slot_desc_r[i].overflow))) begin
        o_wanted[CTX_W'(slot_desc_r[i].session)] = 1'b1;
      end
    end
  end

  // Slots that may still be forwarded
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      waiting[i] = slot_valid_r[i] && (slot_state_r[i] == SLOT_FORWARD || (slot_state_r[i] == SLOT_DECIDE
          && !slot_desc_r[i].garbled && !slot_desc_r[i].overflow));
    end
  end

  // Followers
  alb_hold_egress_follow #(
      .SESSIONS(SESSIONS),
      .SLOTS   (SLOTS)
  ) u_follow (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_waiting         (waiting),
      .i_wanted          (o_wanted),
      .i_older           (older_r),
      .i_same_session    (same_session_r),
      .i_slot_desc       (slot_desc_r),
      .i_head_valid      (i_desc_valid),
      .i_head            (i_desc),
      .i_offer_slot      (offer_slot),
      .o_follow_valid    (o_follow_valid),
      .o_follow_deadline (o_follow_deadline),
      .o_new_has_follower(o_new_has_follower),
      .o_new_deadline    (o_new_deadline)
  );

  // Which slots hold the same session, noted as each slot fills so that the
  // offer compares no sessions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SLOTS; i++) begin
        same_session_r[i] <= '0;
      end
    end else if (fill) begin
      for (int j = 0; j < SLOTS; j++) begin
        same_session_r[slot_free_index][j] <= (slot_desc_r[j].session == i_desc.session);
        same_session_r[j][slot_free_index] <= (slot_desc_r[j].session == i_desc.session);
      end
      same_session_r[slot_free_index][slot_free_index] <= 1'b1;
    end
  end

  // Slot states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r   <= '0;
      slot_forward_r <= '0;
      slot_record_r  <= '0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_state_r[i] <= SLOT_DECIDE;
        older_r[i]      <= '0;
      end
    end else begin
      if (fill) begin
        slot_valid_r[slot_free_index] <= 1'b1;
        slot_state_r[slot_free_index] <= SLOT_DECIDE;
        for (int j = 0; j < SLOTS; j++) begin
          older_r[j][slot_free_index] <= slot_valid_r[j];
        end
        older_r[slot_free_index] <= '0;
      end
      if (pair_done) begin
        if (pair_forward) begin
          slot_state_r[pair_slot] <= SLOT_FORWARD;
        end else if (pair_admin) begin
          slot_state_r[pair_slot]   <= SLOT_ADMIN;
          slot_forward_r[pair_slot] <= (action == ACT_FORWARD_ADMIN);
          slot_record_r[pair_slot]  <= pair_record;
        end else begin
          slot_valid_r[pair_slot] <= 1'b0;
        end
      end
      if (admin_finish) begin
        slot_state_r[adm_slot_r] <= slot_forward_r[adm_slot_r] ? SLOT_FORWARD : SLOT_ADMIN_FREE;
        if (!slot_forward_r[adm_slot_r] && slot_desc_r[adm_slot_r].pages == '0) begin
          slot_valid_r[adm_slot_r] <= 1'b0;
        end
      end
      if (admin_free_go) begin
        slot_valid_r[admin_free_index] <= 1'b0;
      end
      if (offer_taken) begin
        slot_valid_r[offer_slot] <= 1'b0;
      end
    end
  end

  // Freed chains
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_r       <= '0;
    end else begin
      if (free_valid_r && i_free_ready) begin
        free_valid_r <= 1'b0;
      end
      if (admin_free_go) begin
        free_valid_r      <= 1'b1;
        free_r.first_page <= slot_desc_r[admin_free_index].first_page;
        free_r.last_page  <= slot_desc_r[admin_free_index].last_page;
        free_r.pages      <= slot_desc_r[admin_free_index].pages;
      end else if (pair_done && pair_free) begin
        free_valid_r      <= 1'b1;
        free_r.first_page <= pair.first_page;
        free_r.last_page  <= pair.last_page;
        free_r.pages      <= pair.pages;
      end
    end
  end

  assign o_free_valid = free_valid_r;
  assign o_free = free_r;

  // Admin copy: header beat, then the message
  assign adm_can_load = !adm_out_valid_r || i_admin_ready;
  assign adm_emit = adm_can_load && ((adm_state_r == ADM_HEADER)
      || (adm_state_r == ADM_DATA && adm_buf_r == BUF_FULL));
  assign adm_last_beat = (adm_remaining_r <= MSG_LEN_W'(KEEP_W));
  assign admin_finish = adm_emit && (adm_state_r == ADM_DATA) && adm_last_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_state_r     <= ADM_IDLE;
      adm_slot_r      <= '0;
      adm_buf_r       <= BUF_EMPTY;
      adm_index_r     <= '0;
      adm_remaining_r <= '0;
      adm_page_r      <= '0;
      adm_line_bit_r  <= 1'b0;
      adm_session_r   <= '0;
      adm_length_r    <= '0;
      adm_cause_r     <= ADM_SESSION_MSG;
    end else begin
      case (adm_state_r)
        ADM_IDLE: begin
          if (admin_start) begin
            adm_state_r     <= ADM_HEADER;
            adm_slot_r      <= admin_pick;
            adm_session_r   <= slot_desc_r[admin_pick].session;
            adm_length_r    <= admin_length;
            adm_cause_r     <= slot_cause_r[admin_pick];
            adm_buf_r       <= BUF_FULL;
            adm_index_r     <= '0;
            adm_remaining_r <= admin_length;
            adm_page_r      <= slot_desc_r[admin_pick].first_page;
            adm_line_bit_r  <= 1'b1;
          end
        end
        ADM_HEADER: begin
          if (adm_emit) adm_state_r <= ADM_DATA;
        end
        default: begin
          if (adm_emit) begin
            adm_index_r     <= adm_index_r + 2'd1;
            adm_remaining_r <= adm_last_beat ? '0 : adm_remaining_r - MSG_LEN_W'(KEEP_W);
            if (adm_last_beat) begin
              adm_state_r <= ADM_IDLE;
              adm_buf_r   <= BUF_EMPTY;
            end else if (adm_index_r == 2'(BEATS_PER_LINE - 1)) begin
              adm_buf_r <= BUF_EMPTY;
            end
          end
          if (admin_go) begin
            adm_buf_r      <= BUF_PENDING;
            adm_line_bit_r <= !adm_line_bit_r;
            if (adm_line_bit_r) begin
              adm_page_r <= i_link_next;
            end
          end
          if (adm_buf_r == BUF_PENDING) begin
            adm_buf_r <= BUF_FULL;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (admin_start) begin
      adm_line_r <= slot_line_r[admin_pick];
    end else if (adm_buf_r == BUF_PENDING) begin
      adm_line_r <= i_rd_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_out_valid_r <= 1'b0;
      adm_out_data_r  <= '0;
      adm_out_keep_r  <= '0;
      adm_out_last_r  <= 1'b0;
    end else if (adm_can_load) begin
      adm_out_valid_r <= adm_emit;
      if (adm_state_r == ADM_HEADER) begin
        adm_out_data_r        <= '0;
        adm_out_data_r[7:0]   <= adm_cause_r;
        adm_out_data_r[8]     <= DIR;
        adm_out_data_r[21:16] <= adm_session_r;
        adm_out_data_r[42:32] <= adm_length_r;
        adm_out_keep_r        <= '1;
        adm_out_last_r        <= 1'b0;
      end else begin
        adm_out_data_r <= adm_line_r[DATA_W*adm_index_r+:DATA_W];
        adm_out_keep_r <= keep_of(adm_remaining_r);
        adm_out_last_r <= adm_last_beat;
      end
    end
  end

  assign o_admin_valid = adm_out_valid_r;
  assign o_admin_data  = adm_out_data_r;
  assign o_admin_keep  = adm_out_keep_r;
  assign o_admin_last  = adm_out_last_r;

`ifndef SYNTHESIS
  a_dec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_push |-> !dec_full)
  else $error("alb_hold_egress: decision queue overflow");
  a_dec_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!pair_empty && !pair.garbled && pair_has_dec) |-> (dec_head.session == pair.session))
  else
    $error(
        "alb_hold_egress: decision for session %0d paired with a message of session %0d",
        dec_head.session,
        pair.session
    );
  a_abandoned_not_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!pair_empty && !pair.garbled && pair.overflow && pair_has_dec)
      |-> (dec_head.action inside {ACT_DISCARD, ACT_ADMIN}))
  else
    $error(
        "alb_hold_egress: abandoned message of session %0d decided %s",
        pair.session,
        dec_head.action.name()
    );
  a_admin_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_admin_valid && !i_admin_ready) |=> (o_admin_valid && $stable(
      o_admin_data
  )))
  else $error("alb_hold_egress: admin beat changed while stalled");
  for (genvar i = 0; i < SLOTS; i++) begin : g_same_session_checks
    for (genvar j = 0; j < SLOTS; j++) begin : g_pair
      if (i != j) begin : g_other
        a_same_session :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (slot_valid_r[i] && slot_valid_r[j]) |->
            (same_session_r[i][j] == (slot_desc_r[i].session == slot_desc_r[j].session)))
        else $error("alb_hold_egress: same-session flags of slots %0d and %0d disagree", i, j);
      end
    end
  end
  a_offer_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_offer_keep |-> o_new_valid)
  else $error("alb_hold_egress: kept offer withdrawn");
  a_offer_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_new_valid |-> !i_busy[CTX_W'(o_new_desc.session)])
  else $error("alb_hold_egress: message offered for a busy session");
`endif

endmodule
