// Risk engine: every issued op runs through a fixed pipeline with no stall.
// The number record joins the op, the tick, lot, collar and notional units run
// side by side, and a report's new exposure is worked out from the order table.
// Exposure and session state are read just before the decision and forwarded
// between ops in flight, so every op sees every older decision.
module alb_risk
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned ORDERS = 8192,
    parameter int unsigned INSTRUMENTS = 4096,
    parameter int unsigned PRICE_SCALE = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_issue_valid,
    input  issue_t         i_issue,
    output risk_feedback_t o_feedback,

    // Place of an insert, chosen by the index at L2
    output logic                        o_place_next_valid,
    output logic       [PIPE_TAG_W-1:0] o_place_next_tag,
    input  logic                        i_place_found,
    input  order_loc_t                  i_place,

    input logic        [1:0] i_num_valid,
    input num_record_t [1:0] i_num,
    input logic        [1:0] i_msg_flag_valid,
    input logic        [1:0] i_msg_overflow,

    input  logic [ SESSIONS-1:0] i_session_kill,
    input  logic [ ACCOUNTS-1:0] i_account_kill,
    input  logic                 i_release_valid,
    input  logic [SESSION_W-1:0] i_release_session,
    output logic [ SESSIONS-1:0] o_session_stopped,

    input  logic      i_cmd_valid,
    input  host_cmd_t i_cmd,
    output logic      o_rsp_valid,
    output host_rsp_t o_rsp,

    output logic      [1:0] o_dec_valid,
    output decision_t [1:0] o_dec,
    output logic            o_rej_valid,
    output reject_t         o_rej,

    output logic [COUNTERS-1:0] o_cnt_inc
);

  localparam int unsigned ORDER_W = $clog2(ORDERS);
  localparam int unsigned INSTR_W = $clog2(INSTRUMENTS);
  localparam int unsigned TAGS = 2 ** PIPE_TAG_W;
  localparam int unsigned KILL_DELAY = 4;
  localparam int unsigned STAGES = 11;
  localparam int unsigned STAGE_ENTRY41 = 2;
  localparam int unsigned STAGE_MUL0 = 5;
  localparam int unsigned STAGE_DELTA = 6;
  localparam int unsigned STAGE_L0 = 8;
  localparam int unsigned STAGE_L1 = 9;
  localparam int unsigned STAGE_L2 = 10;
  localparam int unsigned STAGE_W = 11;
  localparam int unsigned SWEEP_LEN = (ORDERS > INSTRUMENTS) ? ORDERS : INSTRUMENTS;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_LEN + 1);
  // Release follows every op issued up to its own cycle: issue to the
  // decision stage is four lookup cycles plus ten here
  localparam int unsigned RELEASE_DELAY = KILL_DELAY + STAGE_L2;

  // Reject fields, parked by tag until the decision
  typedef struct packed {
    logic [15:0] msg_type_str;
    logic [7:0] side;
    logic [CLORDID_CHARS*8-1:0] cl_ord_id;
    logic [CLORDID_CHARS*8-1:0] orig_cl_ord_id;
    logic [SYMBOL_CHARS*8-1:0] symbol;
  } reject_info_t;

  risk_op_t stage_r[STAGES];
  risk_op_t w;

  risk_decision_t out_nxt;
  risk_decision_t out_r;

  // Host command, latched for the op that carries it
  host_cmd_t cmd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r <= '0;
    end else if (i_cmd_valid) begin
      cmd_r <= i_cmd;
    end
  end

  // Init sweep, as long as the lookup's. The flags are registers, so the
  // selects of the RAM write ports hang off a flop and not off a compare.
  logic [SWEEP_W-1:0] sweep_count_r;
  logic sweep_valid;
  logic sweep_valid_r;
  logic sweep_orders_r;
  logic sweep_instruments_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_count_r       <= '0;
      sweep_valid_r       <= 1'b1;
      sweep_orders_r      <= 1'b1;
      sweep_instruments_r <= 1'b1;
    end else if (sweep_valid_r) begin
      sweep_count_r       <= sweep_count_r + 1'b1;
      sweep_valid_r       <= (sweep_count_r != SWEEP_W'(SWEEP_LEN - 1));
      sweep_orders_r      <= (sweep_count_r + 1'b1 < SWEEP_W'(ORDERS));
      sweep_instruments_r <= (sweep_count_r + 1'b1 < SWEEP_W'(INSTRUMENTS));
    end
  end

  assign sweep_valid = sweep_valid_r;

  // Number records and overflow flags, per direction
  logic [1:0] num_pop;
  logic [1:0] num_empty;
  logic [1:0] flag_empty;
  risk_num_t [1:0] num_head;
  logic [1:0] overflow_head;

  alb_risk_numbers u_numbers (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_num_valid     (i_num_valid),
      .i_num           (i_num),
      .i_msg_flag_valid(i_msg_flag_valid),
      .i_msg_overflow  (i_msg_overflow),
      .i_pop           (num_pop),
      .o_head          (num_head),
      .o_overflow      (overflow_head),
      .o_empty         (num_empty),
      .o_flag_empty    (flag_empty)
  );

  // Kill bits as they were when each op issued
  logic [SESSIONS-1:0] session_kill_r[KILL_DELAY];
  logic [ACCOUNTS-1:0] account_kill_r[KILL_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < KILL_DELAY; stage++) begin
        session_kill_r[stage] <= '0;
        account_kill_r[stage] <= '0;
      end
    end else begin
      session_kill_r[0] <= i_session_kill;
      account_kill_r[0] <= i_account_kill;
      for (int stage = 1; stage < KILL_DELAY; stage++) begin
        session_kill_r[stage] <= session_kill_r[stage-1];
        account_kill_r[stage] <= account_kill_r[stage-1];
      end
    end
  end

  // R0: the op arrives
  risk_op_t r0;

  always_comb begin
    r0 = '0;
    r0.valid = i_issue_valid;
    r0.tag = i_issue.tag;
    r0.host = i_issue.host;
    r0.cmd = i_issue.cmd;
    r0.dir = i_issue.dir;
    r0.session = i_issue.session;
    r0.msg_type = i_issue.msg_type;
    r0.malformed = i_issue.malformed;
    r0.poss_dup = i_issue.poss_dup;
    r0.gap_fill = i_issue.gap_fill;
    r0.side = i_issue.side;
    r0.ord_type = i_issue.ord_type;
    r0.exec_type = i_issue.exec_type;
    r0.cxl_rej_to = i_issue.cxl_rej_to;
    r0.credit = i_issue.credit;
    r0.instr_found = i_issue.instr_found;
    r0.instrument = i_issue.instrument;
    r0.account_found = i_issue.account_found;
    r0.account = i_issue.account;
    r0.buy = i_issue.buy;
    r0.ord = i_issue.ord;
    r0.orig = i_issue.orig;
    r0.claim = i_issue.claim;
    r0.variant_slot = i_issue.variant_slot;
    r0.ref_end = i_issue.ref_end;
    r0.ref_seq = i_issue.ref_seq;
    r0.ref_epoch = i_issue.ref_epoch;
    r0.max_qty = i_issue.entry.max_qty;
    r0.position_limit = i_issue.entry.position_limit;
    r0.band = i_issue.entry.band;
    r0.multiplier = i_issue.entry.multiplier;
    r0.orig_multiplier = i_issue.orig_multiplier;
    r0.session_kill = session_kill_r[KILL_DELAY-1][i_issue.session[$clog2(SESSIONS)-1:0]];
    r0.account_kill = i_issue.account_found && account_kill_r[KILL_DELAY-1][i_issue.account];
  end

  // Tick and lot operands wait one cycle with the op
  instr_entry_t r1_entry;
  logic [RECIP_W-1:0] r1_tick_recip;
  logic [RECIP_W-1:0] r1_lot_recip;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_entry <= '0;
      r1_tick_recip <= '0;
      r1_lot_recip <= '0;
    end else if (i_issue_valid) begin
      r1_entry <= i_issue.entry;
      r1_tick_recip <= i_issue.tick_recip;
      r1_lot_recip <= i_issue.lot_recip;
    end
  end

  // Reject fields, parked by tag
  reject_info_t reject_info;
  reject_info_t reject_info_q;

  assign reject_info = '{
          msg_type_str: i_issue.msg_type_str,
          side: i_issue.side,
          cl_ord_id: i_issue.cl_ord_id,
          orig_cl_ord_id: i_issue.orig_cl_ord_id,
          symbol: i_issue.symbol
      };

  alb_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH($bits(reject_info_t))
  ) u_reject_info (
      .i_clk  (i_clk),
      .i_re   (stage_r[STAGE_L2-1].valid),
      .i_raddr(stage_r[STAGE_L2-1].tag),
      .o_rdata(reject_info_q),
      .i_we   (i_issue_valid),
      .i_waddr(i_issue.tag),
      .i_wdata(reject_info)
  );

  // Order table: 11 is read at R0, 41 at R1; reports issue two cycles apart
  logic table_re;
  logic [ORDER_W-1:0] table_raddr;
  order_entry_t table_q;
  logic table_we;
  logic [ORDER_W-1:0] table_waddr;
  order_entry_t table_wdata;
  logic r0_reads;
  logic r1_reads;
  logic r1_table_read;

  function automatic logic [COUNTERS-1:0] counter_bit(input counter_e counter);
    return COUNTERS'(1) << counter;
  endfunction

  function automatic logic is_report(input logic host, input dir_e dir, input msg_type_e msg_type);
    return !host && dir == DIR_EXCHANGE && msg_type inside {MT_EXEC_REPORT, MT_CANCEL_REJ};
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_table_read <= 1'b0;
    end else begin
      r1_table_read <= r0_reads;
    end
  end

  assign r0_reads = r0.valid && (is_report(
      r0.host, r0.dir, r0.msg_type
  ) || (r0.host && r0.cmd inside {CMD_ORDER_READ, CMD_ORDER_END}));
  assign r1_reads = stage_r[0].valid && is_report(
      stage_r[0].host, stage_r[0].dir, stage_r[0].msg_type
  );
  assign table_re = r0_reads || r1_reads;
  assign table_raddr = r1_reads ? ORDER_W'(stage_r[0].orig.attr.order_index) :
                                  ORDER_W'(r0.ord.attr.order_index);

  alb_ram_1r1w #(
      .DEPTH(ORDERS),
      .WIDTH($bits(order_entry_t))
  ) u_table (
      .i_clk  (i_clk),
      .i_re   (table_re),
      .i_raddr(table_raddr),
      .o_rdata(table_q),
      .i_we   (table_we || sweep_orders_r),
      .i_waddr(sweep_valid ? sweep_count_r[ORDER_W-1:0] : table_waddr),
      .i_wdata(sweep_valid ? '0 : table_wdata)
  );

  // R1: number record, arithmetic start
  risk_op_t  r1;
  risk_num_t host_num;

  // The host number record is worked out a cycle after the command is latched,
  // well before the command issues, so the negate stays off the R1 path
  risk_num_t host_num_nxt;

  always_comb begin
    logic signed [PRICE_W-1:0] price;
    price = cmd_r.data[256+:PRICE_W];
    host_num_nxt = '0;
    host_num_nxt.price = price;
    host_num_nxt.price_abs = price[PRICE_W-1] ? PRICE_W'(-price) : PRICE_W'(price);
    host_num_nxt.qty = cmd_r.data[320+:QTY_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_num <= '0;
    end else begin
      host_num <= host_num_nxt;
    end
  end

  always_comb begin
    r1 = stage_r[0];
    num_pop = '0;
    if (r1.valid && !r1.host) begin
      num_pop[r1.dir] = 1'b1;
      r1.num = num_head[r1.dir];
      r1.overflow = overflow_head[r1.dir];
    end else if (r1.host) begin
      r1.num = host_num;
    end
    r1.entry_ord = r1_table_read ? table_q : '0;
  end

  logic tick_valid;
  logic tick_multiple;
  logic lot_valid;
  logic lot_multiple;
  logic collar_valid;
  logic collar_within;
  logic mul0_valid;
  logic [NOTIONAL_W-1:0] mul0_product;
  logic [1:0] mul_leaves_valid;
  logic [1:0][NOTIONAL_W-1:0] leaves_product;
  logic [1:0][PRICE_W-1:0] leaves_price_abs;
  logic fill_valid;
  logic [1:0][NOTIONAL_W-1:0] fill_product;
  risk_op_t r2;

  alb_risk_arith u_arith (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_r1_valid       (r1.valid),
      .i_r1_num         (r1.num),
      .i_r1_fill        (is_report(r1.host, r1.dir, r1.msg_type)),
      .i_r1_multiplier  (r1.multiplier),
      .i_r1_entry       (r1_entry),
      .i_tick_recip     (r1_tick_recip),
      .i_lot_recip      (r1_lot_recip),
      .i_r2_valid       (r2.valid),
      .i_leaves_price   (leaves_price_abs),
      .i_leaves         (r2.num.leaves),
      .i_r2_multiplier  ({r2.orig_multiplier, r2.multiplier}),
      .i_r5_multiplier  ({stage_r[STAGE_MUL0-1].orig_multiplier, stage_r[STAGE_MUL0-1].multiplier}),
      .o_tick_valid     (tick_valid),
      .o_tick_multiple  (tick_multiple),
      .o_lot_valid      (lot_valid),
      .o_lot_multiple   (lot_multiple),
      .o_collar_valid   (collar_valid),
      .o_collar_within  (collar_within),
      .o_notional_valid (mul0_valid),
      .o_notional       (mul0_product),
      .o_leaves_valid   (mul_leaves_valid),
      .o_leaves_notional(leaves_product),
      .o_fill_valid     (fill_valid),
      .o_fill_notional  (fill_product)
  );

  // R2: entry of 41; the leaves notional of both entries starts, because
  // which of them the report acts on is known only at R6
  order_entry_t [1:0] r2_entry;
  order_entry_t r2_table_orig;
  logic [1:0][PRICE_W-1:0] r2_price;
  logic [1:0][INSTR_INDEX_W-1:0] r2_probe_instrument;
  logic [1:0][MULT_W-1:0] r2_probe_multiplier;
  logic [1:0][MULT_W-1:0] r2_multiplier;

  assign r2_table_orig = is_report(
      stage_r[STAGE_ENTRY41-1].host, stage_r[STAGE_ENTRY41-1].dir, stage_r[STAGE_ENTRY41-1].msg_type
  ) ? table_q : '0;

  // Undecided claims in the stages, for the owner search of R2 and R6
  logic [STAGES-1:0] stage_claim;
  logic [STAGES-1:0][PIPE_TAG_W-1:0] stage_tag;
  logic [STAGES-1:0][PRICE_W-1:0] stage_price;

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_claim[stage] = stage_r[stage].valid && stage_r[stage].claim;
      stage_tag[stage]   = stage_r[stage].tag;
      stage_price[stage] = stage_r[stage].num.price;
    end
  end

  // The stages from first_stage to last_stage that hold the claim of
  // owner_tag, and its price
  function automatic logic [STAGES-1:0] find_owner(
      input logic [PIPE_TAG_W-1:0] owner_tag, input int first_stage, input int last_stage,
      input logic [STAGES-1:0] claim, input logic [STAGES-1:0][PIPE_TAG_W-1:0] tag,
      input logic [STAGES-1:0][PRICE_W-1:0] price, output logic [PRICE_W-1:0] owner_price);
    logic [STAGES-1:0] match;
    match = '0;
    owner_price = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (stage >= first_stage && stage <= last_stage && claim[stage] &&
          tag[stage] == owner_tag) begin
        match[stage] = 1'b1;
        owner_price  = price[stage];
      end
    end
    return match;
  endfunction

  // An op that has claimed a key and not yet decided is still in the stages,
  // and the record of its tag is still that of the op before it. An insert
  // of a key with no entry lends its price, the one its entry will carry. If
  // it is refused the key is absent and the report never uses that leaves
  // notional.
  order_probe_t [1:0] r2_probe;
  logic [1:0] r2_owner_live;
  logic [1:0][PRICE_W-1:0] r2_owner_price;

  assign r2_probe = {stage_r[STAGE_ENTRY41-1].orig, stage_r[STAGE_ENTRY41-1].ord};
  assign r2_probe_instrument = {
    stage_r[STAGE_ENTRY41-1].orig.attr.instrument, stage_r[STAGE_ENTRY41-1].instrument
  };
  assign r2_probe_multiplier = {
    stage_r[STAGE_ENTRY41-1].orig_multiplier, stage_r[STAGE_ENTRY41-1].multiplier
  };

  always_comb begin
    for (int key = 0; key < 2; key++) begin
      r2_owner_live[key] = (find_owner(
        r2_probe[key].owner_tag,
        STAGE_ENTRY41,
        STAGE_W - 2,
        stage_claim,
        stage_tag,
        stage_price,
        r2_owner_price[key]
      ) != '0) && r2_probe[key].tentative;
    end
  end

  always_comb begin
    r2 = stage_r[STAGE_ENTRY41-1];
    for (int key = 0; key < 2; key++) begin
      r2_price[key] = (r2_owner_live[key] && !r2_probe[key].found) ? r2_owner_price[key] :
          r2_entry[key].price;
      leaves_price_abs[key] = r2_price[key][PRICE_W-1] ?
          PRICE_W'(-r2_price[key]) : PRICE_W'(r2_price[key]);
    end
    r2.entry_ord  = r2_entry[0];
    r2.entry_orig = r2_entry[1];
    // A report carries the multipliers of its entries to the fill at R5
    if (is_report(r2.host, r2.dir, r2.msg_type)) begin
      r2.multiplier = r2_multiplier[0];
      r2.orig_multiplier = r2_multiplier[1];
    end
  end

  // R5: order notional and collar
  risk_op_t r5;

  always_comb begin
    r5 = stage_r[STAGE_MUL0-1];
    r5.notional = mul0_product;
    r5.collar_ok = collar_within || (r5.band == '0);
  end

  // R6 and R7
  risk_op_t [STAGE_DELTA:STAGE_DELTA-1] r6_stages;
  risk_op_t r6_stage;
  risk_op_t r7;
  logic [1:0] r6_present;
  order_entry_t [1:0] r6_entry;
  logic [1:0][ORDER_INDEX_W-1:0] r6_index;
  logic [1:0] r5_owner_live;

  // The owner search of R6 runs a cycle early, on the op at R5 and the
  // claims one stage behind where they will be, and its result is
  // registered. Every stage moves up by one each cycle, and a slot that R6
  // fills behind a report was empty, so the registered stages are exact.
  // This keeps the tag compares off the path from the W record into R6. The
  // forwarding takes from it whether each owner is still in R7 to L2 then.
  order_probe_t [1:0] r5_probe;
  logic [1:0][STAGES-1:0] r5_owner_match;
  logic [1:0][PRICE_W-1:0] r5_owner_price;
  logic [1:0][STAGES-1:0] r6_owner_match_r;

  assign r5_probe = {stage_r[STAGE_DELTA-2].orig, stage_r[STAGE_DELTA-2].ord};

  always_comb begin
    for (int key = 0; key < 2; key++) begin
      r5_owner_match[key] = find_owner(
        r5_probe[key].owner_tag,
        STAGE_DELTA - 1,
        STAGE_W - 3,
        stage_claim,
        stage_tag,
        stage_price,
        r5_owner_price[key]
      );
      if (!r5_probe[key].tentative) r5_owner_match[key] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r6_owner_match_r <= '0;
    end else begin
      for (int key = 0; key < 2; key++) begin
        r6_owner_match_r[key] <= r5_owner_match[key] << 1;
      end
    end
  end

  always_comb begin
    for (int key = 0; key < 2; key++) begin
      r5_owner_live[key] = (r5_owner_match[key] != '0);
    end
  end

  // The variant search reads only these fields of the records at L0 to L2
  logic [STAGE_W-2:STAGE_DELTA+1] ahead_valid;
  logic [STAGE_W-2:STAGE_DELTA+1][PIPE_TAG_W-1:0] ahead_tag;
  order_entry_t [STAGE_W-2:STAGE_DELTA+1] ahead_entry_new;
  logic [STAGE_W-2:STAGE_DELTA+1] ahead_entry_write;
  logic [STAGE_W-2:STAGE_DELTA+1][ORDER_INDEX_W-1:0] ahead_entry_index;
  logic [STAGE_W-2:STAGE_DELTA+1][1:0] ahead_del_valid;
  logic [STAGE_W-2:STAGE_DELTA+1][1:0][ORDER_INDEX_W-1:0] ahead_free_index;

  always_comb begin
    r6_stages = {stage_r[STAGE_DELTA], stage_r[STAGE_DELTA-1]};
    for (int stage = STAGE_DELTA + 1; stage < STAGE_W - 1; stage++) begin
      ahead_valid[stage] = stage_r[stage].valid;
      ahead_tag[stage] = stage_r[stage].tag;
      ahead_entry_new[stage] = stage_r[stage].entry_new;
      ahead_entry_write[stage] = stage_r[stage].entry_write;
      ahead_entry_index[stage] = stage_r[stage].entry_index;
      ahead_del_valid[stage] = stage_r[stage].del_valid;
      ahead_free_index[stage] = stage_r[stage].free_index;
    end
  end

  alb_risk_r6 #(
      .STAGE_DELTA(STAGE_DELTA),
      .STAGE_W    (STAGE_W)
  ) u_r6 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_stage(r6_stages),
      .i_ahead_valid(ahead_valid),
      .i_ahead_tag(ahead_tag),
      .i_ahead_entry_new(ahead_entry_new),
      .i_ahead_entry_write(ahead_entry_write),
      .i_ahead_entry_index(ahead_entry_index),
      .i_ahead_del_valid(ahead_del_valid),
      .i_ahead_free_index(ahead_free_index),
      .i_owner_match({
        r6_owner_match_r[1][STAGE_W-2:STAGE_DELTA], r6_owner_match_r[0][STAGE_W-2:STAGE_DELTA]
      }),
      .i_present(r6_present),
      .i_entry(r6_entry),
      .i_index(r6_index),
      .i_leaves_notional(leaves_product),
      .i_fill_notional(fill_product),
      .i_host_side(cmd_r.data[224+:8]),
      .o_stage(r6_stage),
      .o_r7(r7)
  );

  // Free order indices
  logic free_pop;
  logic [ORDER_W-1:0] free_head;
  logic free_avail;
  logic free_avail_next;
  logic [1:0] free_push;
  logic [1:0][ORDER_W-1:0] free_push_index;

  alb_free_list #(
      .ORDERS(ORDERS)
  ) u_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sweep_valid(sweep_orders_r),
      .i_sweep_index(sweep_count_r[ORDER_W-1:0]),
      .i_pop        (free_pop),
      .o_head       (free_head),
      .o_avail      (free_avail),
      .o_avail_next (free_avail_next),
      .i_push       (free_push),
      .i_push_index (free_push_index)
  );

  // An insert takes its place at L2, once every older op has decided. Deletes
  // go out at W to the places resolved at L2, because a key inserted by an
  // op in flight had no place at the probe.
  assign o_place_next_valid = stage_r[STAGE_L1-1].valid && stage_r[STAGE_L1-1].claim;
  assign o_place_next_tag = stage_r[STAGE_L1-1].tag;
  order_loc_t [1:0] w_loc;

  // L0..L2: exposure, sessions and the decision
  risk_op_t [STAGE_W-1:STAGE_L0-2] l0_l2_stages;
  risk_op_t l1;
  risk_op_t l2_placed;
  logic [1:0] l2_present;
  logic [1:0][ORDER_INDEX_W-1:0] l2_index;

  always_comb begin
    for (int stage = STAGE_L0 - 2; stage < STAGE_W; stage++) begin
      l0_l2_stages[stage] = stage_r[stage];
    end
  end

  alb_risk_l0_l2 #(
      .SESSIONS     (SESSIONS),
      .INSTRUMENTS  (INSTRUMENTS),
      .RELEASE_DELAY(RELEASE_DELAY),
      .STAGE_L0     (STAGE_L0),
      .STAGE_L1     (STAGE_L1),
      .STAGE_L2     (STAGE_L2),
      .STAGE_W      (STAGE_W)
  ) u_l0_l2 (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_stage          (l0_l2_stages),
      .i_out            (out_r),
      .i_tick_multiple  (tick_multiple),
      .i_lot_multiple   (lot_multiple),
      .i_present        (l2_present),
      .i_place_found    (i_place_found),
      .i_index          (l2_index),
      .i_cmd            (cmd_r),
      .i_free_avail_next(free_avail_next),
      .i_sweep_valid    (sweep_instruments_r),
      .i_sweep_index    (sweep_count_r[INSTR_W-1:0]),
      .i_release_valid  (i_release_valid),
      .i_release_session(i_release_session),
      .o_session_stopped(o_session_stopped),
      .o_l1             (l1),
      .o_l2             (l2_placed),
      .o_out            (out_nxt)
  );

  assign w = stage_r[STAGE_W-1];

  // Stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_r[stage] <= '0;
      end
      out_r <= '0;
    end else begin
      stage_r[0] <= r0;
      stage_r[1] <= r1;
      stage_r[2] <= r2;
      stage_r[3] <= stage_r[2];
      stage_r[4] <= stage_r[3];
      stage_r[5] <= r5;
      stage_r[6] <= r6_stage;
      stage_r[7] <= r7;
      stage_r[8] <= stage_r[7];
      stage_r[9] <= l1;
      stage_r[10] <= l2_placed;
      out_r <= out_nxt;
    end
  end

  // W: outputs, table and free-list updates
  assign free_pop = out_r.valid && out_r.commit_insert;

  always_comb begin
    for (int del = 0; del < 2; del++) begin
      free_push[del] = out_r.valid && out_r.apply && w.del_valid[del];
      free_push_index[del] = ORDER_W'(w.free_index[del]);
    end
  end

  always_comb begin
    table_we = 1'b0;
    table_waddr = '0;
    table_wdata = w.entry_new;
    if (free_pop) begin
      table_we = 1'b1;
      table_waddr = free_head;
    end else if (out_r.valid && out_r.apply && w.entry_write) begin
      table_we = 1'b1;
      table_waddr = ORDER_W'(w.entry_index);
    end
  end

  always_comb begin
    o_feedback = '0;
    o_feedback.valid = out_r.valid;
    o_feedback.tag = w.tag;
    o_feedback.commit = out_r.commit_insert;
    o_feedback.order_index = ORDER_INDEX_W'(free_head);
    o_feedback.credit_return = out_r.credit_return;
    o_feedback.del_valid = free_push;
    o_feedback.del_loc[0] = w_loc[w.acting_orig];
    o_feedback.del_loc[1] = w_loc[1];
  end

  always_comb begin
    o_dec_valid = '0;
    o_dec = '0;
    if (out_r.valid && out_r.dec_valid) begin
      o_dec_valid[out_r.dir] = 1'b1;
      o_dec[out_r.dir] = out_r.dec;
      o_dec[out_r.dir].seq = out_r.seq_ok ? out_r.ref_seq : '0;
      o_dec[out_r.dir].msg_type_str = reject_info_q.msg_type_str;
      if (out_r.dir == DIR_CLIENT) o_dec[DIR_CLIENT].epoch = w.entry_new.origin_epoch;
    end
  end

  // Order entries and keys as older ops left them
  alb_order_forward #(
      .ORDERS(ORDERS)
  ) u_forward (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_w_valid         (out_r.valid),
      .i_w_tag           (w.tag),
      .i_w_claim         (w.claim),
      .i_w_insert        (free_pop),
      .i_w_present_before(out_r.present_before),
      .i_w_index_before  (out_r.index_before),
      .i_w_insert_index  (free_head),
      .i_w_write         (out_r.apply && w.entry_write),
      .i_w_write_index   (w.entry_index),
      .i_w_entry         (table_wdata),
      .i_w_multiplier    (w.multiplier),
      .i_w_del           (free_push),
      .i_w_del_index     (w.free_index),
      .i_r2_probe        ({stage_r[STAGE_ENTRY41-1].orig, stage_r[STAGE_ENTRY41-1].ord}),
      .i_r2_table        ({r2_table_orig, stage_r[STAGE_ENTRY41-1].entry_ord}),
      .i_r2_owner_live   (r2_owner_live),
      .i_r2_instrument   (r2_probe_instrument),
      .i_r2_multiplier   (r2_probe_multiplier),
      .o_r2_entry        (r2_entry),
      .o_r2_multiplier   (r2_multiplier),
      .i_r5_probe        (r5_probe),
      .i_r5_table        ({stage_r[STAGE_DELTA-2].entry_orig, stage_r[STAGE_DELTA-2].entry_ord}),
      .i_r5_owner_live   (r5_owner_live),
      .i_l2_claim        (stage_claim[STAGE_L2-1]),
      .i_l2_tag          (stage_r[STAGE_L2-1].tag),
      .o_r6_present      (r6_present),
      .o_r6_entry        (r6_entry),
      .o_r6_index        (r6_index),
      .i_l2_probe        ({stage_r[STAGE_L2-1].orig, stage_r[STAGE_L2-1].ord}),
      .o_l2_present      (l2_present),
      .o_l2_index        (l2_index),
      .i_l2_place        (i_place),
      .o_w_loc           (w_loc)
  );

  assign o_rej_valid = out_r.valid && out_r.reject;

  always_comb begin
    o_rej = '0;
    o_rej.session = w.session;
    o_rej.kind = out_r.kind;
    o_rej.reason = out_r.reason;
    o_rej.ref_seq = out_r.ref_seq;
    o_rej.ref_msg_type = reject_info_q.msg_type_str;
    o_rej.side = reject_info_q.side;
    o_rej.cl_ord_id = reject_info_q.cl_ord_id;
    o_rej.orig_cl_ord_id = reject_info_q.orig_cl_ord_id;
    o_rej.symbol = reject_info_q.symbol;
  end

  assign o_rsp_valid = out_r.valid && out_r.rsp_valid;
  assign o_rsp = out_r.rsp;
  assign o_cnt_inc = out_r.valid ? out_r.cnt : '0;

  // Stage fields that the last stages do not read, state bits above the
  // mailbox fields, the owner price that only R2 needs, and match bits of
  // stages that R6 does not search
  logic unused_fields;

  assign unused_fields = ^{w, r1_entry, r5_owner_price, r6_owner_match_r};

`ifndef SYNTHESIS
  initial begin
    if (PRICE_SCALE < 4 || PRICE_SCALE > 9) begin
      $error("alb_risk: PRICE_SCALE %0d outside 4 to 9", PRICE_SCALE);
    end
  end

  // The owner search registered at R5 is the one that R6 would make
  order_probe_t [1:0] r6_probe;
  logic [1:0][STAGES-1:0] r6_owner_match;
  logic [1:0][PRICE_W-1:0] r6_owner_price;

  assign r6_probe = {stage_r[STAGE_DELTA-1].orig, stage_r[STAGE_DELTA-1].ord};

  always_comb begin
    for (int key = 0; key < 2; key++) begin
      r6_owner_match[key] = find_owner(
        r6_probe[key].owner_tag,
        STAGE_DELTA,
        STAGE_W - 2,
        stage_claim,
        stage_tag,
        stage_price,
        r6_owner_price[key]
      );
      if (!r6_probe[key].tentative) r6_owner_match[key] = '0;
    end
  end

  logic unused_check;

  assign unused_check = ^r6_owner_price;

  a_owner_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r6_owner_match_r == r6_owner_match)
  else $error("alb_risk: owner search registered at R5 differs from the one at R6");

  // Every op meets its number record and flag
  a_num_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (num_pop != '0) |-> ((num_pop & num_empty) == '0))
  else $error("alb_risk: number record missing when the op needs it");
  a_flag_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (num_pop != '0) |-> ((num_pop & flag_empty) == '0))
  else $error("alb_risk: overflow flag missing when the op needs it");
  a_one_table_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(r0_reads && r1_reads))
  else $error("alb_risk: two order-table reads in one cycle");
  a_arith_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tick_valid == l1.valid) && (lot_valid == l1.valid) && (mul0_valid == r5.valid) &&
    (collar_valid == r5.valid) && (mul_leaves_valid == {2{stage_r[STAGE_DELTA-1].valid}}) &&
    (fill_valid == stage_r[STAGE_DELTA-1].valid))
  else $error("alb_risk: arithmetic result out of step with its op");
  a_host_num_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stage_r[0].valid && stage_r[0].host) |-> !$past(
      i_cmd_valid
  ))
  else $error("alb_risk: host command issued before its number record settled");
  a_insert_has_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_r.valid && out_r.commit_insert) |-> w.claim)
  else $error("alb_risk: order accepted without an index claim");
  a_pop_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_pop |-> free_avail)
  else $error("alb_risk: no free order index for an accepted order");
  a_no_op_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> !sweep_valid)
  else $error("alb_risk: op issued during the init sweep");
`endif

endmodule
