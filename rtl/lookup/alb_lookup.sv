// Lookups of the decision pipeline: the op chosen by the issue stage reads
// the Symbol, Account and ClOrdID tables and its instrument entry, and leaves
// for the risk unit three cycles later. The index RAMs are 1R1W and the
// ClOrdID index has one copy per probe (11 and 41), so no op waits for a port.
module alb_lookup
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned ORDERS = 8192,
    parameter int unsigned INSTRUMENTS = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ops from the decoders
    input  logic [1:0] i_op_valid,
    input  op_t  [1:0] i_op,
    output logic [1:0] o_op_space_ok,

    // RefSeqNum map records for the refusals
    input logic        i_ref_valid,
    input ref_result_t i_ref,

    input logic i_rej_credit_return,

    // Host commands
    input  logic      i_cmd_valid,
    input  host_cmd_t i_cmd,
    output logic      o_rsp_valid,
    output host_rsp_t o_rsp,

    // To the risk unit
    output logic           o_issue_valid,
    output issue_t         o_issue,
    input  risk_feedback_t i_feedback,

    // Place of an insert at its decision
    input  logic                        i_place_next_valid,
    input  logic       [PIPE_TAG_W-1:0] i_place_next_tag,
    output logic                        o_place_found,
    output order_loc_t                  o_place,

    output logic                o_init_done,
    output logic [COUNTERS-1:0] o_cnt_inc
);

  localparam int unsigned WINDOW = 32;
  localparam int unsigned WINDOW_W = $clog2(WINDOW);
  localparam int unsigned SYMBOL_BUCKETS = INSTRUMENTS / 2;
  localparam int unsigned SYMBOL_BUCKET_W = $clog2(SYMBOL_BUCKETS);
  localparam int unsigned ACCOUNT_BUCKETS = ACCOUNTS / 2;
  localparam int unsigned ACCOUNT_BUCKET_W = $clog2(ACCOUNT_BUCKETS);
  localparam int unsigned ORDER_BUCKETS = ORDERS / 2;
  localparam int unsigned ORDER_BUCKET_BITS = $clog2(ORDER_BUCKETS);
  localparam int unsigned INSTR_W = $clog2(INSTRUMENTS);
  localparam int unsigned SWEEP_LEN = (ORDERS > INSTRUMENTS) ? ORDERS : INSTRUMENTS;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_LEN + 1);
  localparam int unsigned SYMBOL_SLOT_W = 1 + INSTR_W + SYMBOL_CHARS * 8;
  localparam int unsigned ACCOUNT_SLOT_W = 1 + ACCOUNT_W + ACCOUNT_CHARS * 8;
  localparam int unsigned ENTRY_W = $bits(instr_entry_t) + 2 * RECIP_W;

  // Init sweep
  logic [SWEEP_W-1:0] sweep_count_r;
  logic sweep_valid;
  logic init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_count_r <= '0;
      init_done_r   <= 1'b0;
    end else if (!init_done_r) begin
      sweep_count_r <= sweep_count_r + 1'b1;
      init_done_r   <= (sweep_count_r == SWEEP_W'(SWEEP_LEN - 1));
    end
  end

  assign sweep_valid = !init_done_r;
  assign o_init_done = init_done_r;

  // Issue stage
  logic issue_any;
  logic issue_to_risk;
  logic host_issue;
  logic issue_credit;
  logic claim_req_issue;
  op_t issue_op;
  logic [PIPE_TAG_W-1:0] tag_r;
  logic variant_slot;
  host_cmd_t cmd_r;
  logic [RECIP_W-1:0] tick_recip_r;
  logic [RECIP_W-1:0] lot_recip_r;
  logic mover_want;
  logic mover_go;
  logic [WINDOW_W:0] window_count;
  logic claim_shared;
  logic claim_live;
  logic ref_end;
  logic [SEQ_TEXT_W-1:0] ref_seq_text;
  logic [EPOCH_W-1:0] ref_epoch;

  alb_issue #(
      .SESSIONS(SESSIONS),
      .WINDOW  (WINDOW)
  ) u_issue (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init_done        (init_done_r),
      .i_op_valid         (i_op_valid),
      .i_op               (i_op),
      .o_op_space_ok      (o_op_space_ok),
      .i_ref_valid        (i_ref_valid),
      .i_ref              (i_ref),
      .i_rej_credit_return(i_rej_credit_return),
      .i_cmd_valid        (i_cmd_valid),
      .i_cmd              (i_cmd),
      .i_feedback         (i_feedback),
      .i_window_count     (window_count),
      .i_claim_shared     (claim_shared),
      .i_claim_live       (claim_live),
      .i_mover_want       (mover_want),
      .o_mover_go         (mover_go),
      .o_issue_any        (issue_any),
      .o_issue_to_risk    (issue_to_risk),
      .o_host_issue       (host_issue),
      .o_issue_credit     (issue_credit),
      .o_claim_req        (claim_req_issue),
      .o_issue_op         (issue_op),
      .o_tag              (tag_r),
      .o_variant_slot     (variant_slot),
      .o_ref_end          (ref_end),
      .o_ref_seq_text     (ref_seq_text),
      .o_ref_epoch        (ref_epoch),
      .o_cmd              (cmd_r),
      .o_tick_recip       (tick_recip_r),
      .o_lot_recip        (lot_recip_r)
  );

  // Address stage: the op chosen in the last cycle reads the index RAMs.
  // Choosing and addressing in one cycle does not close timing.
  logic p0_valid;
  logic p0_risk;
  logic p0_host;
  logic p0_credit;
  logic p0_claim_req;
  logic p0_variant_slot;
  op_t p0_op;
  logic [PIPE_TAG_W-1:0] p0_tag;
  logic p0_ref_end;
  logic [SEQ_TEXT_W-1:0] p0_ref_text;
  logic [EPOCH_W-1:0] p0_ref_epoch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p0_valid <= 1'b0;
      p0_risk <= 1'b0;
      p0_host <= 1'b0;
      p0_credit <= 1'b0;
      p0_claim_req <= 1'b0;
      p0_variant_slot <= 1'b0;
      p0_op <= '0;
      p0_tag <= '0;
      p0_ref_end <= 1'b0;
      p0_ref_text <= '0;
      p0_ref_epoch <= '0;
    end else begin
      p0_valid <= issue_any;
      p0_risk <= issue_to_risk;
      p0_host <= host_issue;
      p0_credit <= issue_credit;
      p0_claim_req <= claim_req_issue;
      p0_variant_slot <= variant_slot;
      p0_ref_end <= ref_end;
      if (issue_any) begin
        p0_op  <= issue_op;
        p0_tag <= tag_r;
      end
      if (ref_end) begin
        p0_ref_text  <= ref_seq_text;
        p0_ref_epoch <= ref_epoch;
      end
    end
  end

  // Symbol and Account tables
  logic symbol_found;
  logic [INSTR_W-1:0] symbol_index;
  logic [1:0][1:0][SYMBOL_SLOT_W-1:0] symbol_slot;
  logic account_found;
  logic [ACCOUNT_W-1:0] account_index;
  logic [1:0][1:0][ACCOUNT_SLOT_W-1:0] account_slot;
  logic symbol_host;
  logic account_host;
  logic [1:0][SYMBOL_BUCKET_W-1:0] symbol_bucket;
  logic [1:0][ACCOUNT_BUCKET_W-1:0] account_bucket;

  assign symbol_host  = p0_host && cmd_r.op inside {CMD_SYMBOL_SLOT_WR, CMD_SYMBOL_SLOT_RD};
  assign account_host = p0_host && cmd_r.op inside {CMD_ACCOUNT_SLOT_WR, CMD_ACCOUNT_SLOT_RD};

  always_comb begin
    for (int way = 0; way < 2; way++) begin
      symbol_bucket[way] = symbol_host ? cmd_r.index[SYMBOL_BUCKET_W-1:0] :
                                         p0_op.symbol_hash[way][SYMBOL_BUCKET_W-1:0];
      account_bucket[way] = account_host ? cmd_r.index[ACCOUNT_BUCKET_W-1:0] :
                                           p0_op.account_hash[way][ACCOUNT_BUCKET_W-1:0];
    end
  end

  logic symbol_wr;
  logic account_wr;
  logic symbol_index_ok;
  logic account_index_ok;

  assign symbol_index_ok = (cmd_r.index < CMD_INDEX_W'(SYMBOL_BUCKETS)) &&
      (cmd_r.data[32+:32] < 32'(INSTRUMENTS));
  assign account_index_ok = (cmd_r.index < CMD_INDEX_W'(ACCOUNT_BUCKETS)) &&
      (cmd_r.data[32+:32] < 32'(ACCOUNTS));
  assign symbol_wr = p0_host && cmd_r.op == CMD_SYMBOL_SLOT_WR && symbol_index_ok;
  assign account_wr = p0_host && cmd_r.op == CMD_ACCOUNT_SLOT_WR && account_index_ok;

  alb_key_table #(
      .BUCKETS(SYMBOL_BUCKETS),
      .INDEX_W(INSTR_W)
  ) u_symbol (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(p0_valid),
      .i_rd_bucket(symbol_bucket),
      .i_key(p0_op.symbol),
      .o_found(symbol_found),
      .o_index(symbol_index),
      .o_slot(symbol_slot),
      .i_wr_en(symbol_wr || (sweep_valid && sweep_count_r < SWEEP_W'(SYMBOL_BUCKETS))),
      .i_wr_all(sweep_valid),
      .i_wr_way(cmd_r.data[0]),
      .i_wr_slot(cmd_r.data[1]),
      .i_wr_bucket(sweep_valid ? sweep_count_r[SYMBOL_BUCKET_W-1:0] :
                                 cmd_r.index[SYMBOL_BUCKET_W-1:0]),
      .i_wr_data  (sweep_valid ? '0 : {cmd_r.data[2], cmd_r.data[32+:INSTR_W],
                                       cmd_r.data[64+:SYMBOL_CHARS*8]})
  );

  alb_key_table #(
      .BUCKETS(ACCOUNT_BUCKETS),
      .INDEX_W(ACCOUNT_W)
  ) u_account (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(p0_valid),
      .i_rd_bucket(account_bucket),
      .i_key(p0_op.account),
      .o_found(account_found),
      .o_index(account_index),
      .o_slot(account_slot),
      .i_wr_en(account_wr || (sweep_valid && sweep_count_r < SWEEP_W'(ACCOUNT_BUCKETS))),
      .i_wr_all(sweep_valid),
      .i_wr_way(cmd_r.data[0]),
      .i_wr_slot(cmd_r.data[1]),
      .i_wr_bucket(sweep_valid ? sweep_count_r[ACCOUNT_BUCKET_W-1:0] :
                                 cmd_r.index[ACCOUNT_BUCKET_W-1:0]),
      .i_wr_data  (sweep_valid ? '0 : {cmd_r.data[2], cmd_r.data[32+:ACCOUNT_W],
                                       cmd_r.data[64+:ACCOUNT_CHARS*8]})
  );

  // Stage 1
  logic s1_valid;
  logic s1_risk;
  logic s1_host;
  logic s1_credit;
  logic s1_claim_req;
  logic s1_variant_slot;
  op_t s1_op;
  logic [PIPE_TAG_W-1:0] s1_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid <= 1'b0;
      s1_risk <= 1'b0;
      s1_host <= 1'b0;
      s1_credit <= 1'b0;
      s1_claim_req <= 1'b0;
      s1_variant_slot <= 1'b0;
      s1_op <= '0;
      s1_tag <= '0;
    end else begin
      s1_valid <= p0_valid;
      s1_risk <= p0_risk;
      s1_host <= p0_host;
      s1_credit <= p0_credit;
      s1_claim_req <= p0_valid && p0_claim_req;
      s1_variant_slot <= p0_valid && p0_variant_slot;
      if (p0_valid) begin
        s1_op  <= p0_op;
        s1_tag <= p0_tag;
      end
    end
  end

  // Client 34 of a refused order, from ten BCD digits to binary over the
  // lookup stages: digit pairs, then groups of four, then the top six digits
  localparam int unsigned PAIR_W = 7;
  localparam int unsigned QUAD_W = 14;
  localparam int unsigned UPPER_W = 20;
  localparam int unsigned PAIRS = SEQ_TEXT_DIGITS / 2;

  logic s1_ref_end;
  logic [PAIRS-1:0][PAIR_W-1:0] s1_ref_pair;
  logic s2_ref_end;
  logic [2:0][QUAD_W-1:0] s2_ref_quad;
  logic s3_ref_end;
  logic [UPPER_W-1:0] s3_ref_upper;
  logic [QUAD_W-1:0] s3_ref_lower;
  logic [SEQ_W-1:0] s3_ref_seq;
  logic [2:0][EPOCH_W-1:0] ref_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_ref_end   <= 1'b0;
      s2_ref_end   <= 1'b0;
      s3_ref_end   <= 1'b0;
      s1_ref_pair  <= '0;
      s2_ref_quad  <= '0;
      s3_ref_upper <= '0;
      s3_ref_lower <= '0;
      ref_epoch_r  <= '0;
    end else begin
      s1_ref_end <= p0_ref_end;
      s2_ref_end <= s1_ref_end;
      s3_ref_end <= s2_ref_end;
      for (int pair = 0; pair < int'(PAIRS); pair++) begin
        s1_ref_pair[pair] <= PAIR_W'(p0_ref_text[8*pair+4+:4]) * PAIR_W'(10) +
            PAIR_W'(p0_ref_text[8*pair+:4]);
      end
      s2_ref_quad[0] <= QUAD_W'(s1_ref_pair[1]) * QUAD_W'(100) + QUAD_W'(s1_ref_pair[0]);
      s2_ref_quad[1] <= QUAD_W'(s1_ref_pair[3]) * QUAD_W'(100) + QUAD_W'(s1_ref_pair[2]);
      s2_ref_quad[2] <= QUAD_W'(s1_ref_pair[4]);
      s3_ref_upper   <= UPPER_W'(s2_ref_quad[2]) * UPPER_W'(10_000) + UPPER_W'(s2_ref_quad[1]);
      s3_ref_lower   <= s2_ref_quad[0];
      ref_epoch_r    <= {ref_epoch_r[1:0], p0_ref_epoch};
    end
  end

  // A client 34 is below 2^32, so the sum modulo 2^32 is exact
  assign s3_ref_seq = SEQ_W'(s3_ref_upper) * SEQ_W'(10_000) + SEQ_W'(s3_ref_lower);

  // ClOrdID index
  order_probe_t probe_ord;
  order_probe_t probe_orig;
  logic claim;
  order_attr_t claim_attr;
  logic claim_req;
  logic stash_insert;
  logic relocation;

  assign claim_req = p0_claim_req;

  alb_order_index #(
      .ORDERS(ORDERS),
      .WINDOW(WINDOW)
  ) u_order_index (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_probe_valid     (p0_valid),
      .i_probe_track     (p0_risk),
      .i_key_a           ({p0_op.session, p0_op.cl_ord_id}),
      .i_hash_a          (p0_op.cl_ord_id_hash),
      .i_key_b           ({p0_op.session, p0_op.orig_cl_ord_id}),
      .i_hash_b          (p0_op.orig_cl_ord_id_hash),
      .i_tag             (p0_tag),
      .i_claim_req       (claim_req),
      .i_claim_from_b    (!p0_host && p0_op.msg_type == MT_REPLACE),
      .i_claim_attr      (claim_attr),
      .o_probe_a         (probe_ord),
      .o_probe_b         (probe_orig),
      .o_claim           (claim),
      .i_feedback        (i_feedback),
      .i_place_next_valid(i_place_next_valid),
      .i_place_next_tag  (i_place_next_tag),
      .o_place_found     (o_place_found),
      .o_place           (o_place),
      .i_sweep_valid     (sweep_valid && sweep_count_r < SWEEP_W'(ORDER_BUCKETS)),
      .i_sweep_bucket    (sweep_count_r[ORDER_BUCKET_BITS-1:0]),
      .o_mover_want      (mover_want),
      .i_mover_go        (mover_go),
      .o_relocation      (relocation),
      .o_window_count    (window_count),
      .o_stash_insert    (stash_insert)
  );

  // A refusal takes the key as committed, without the claims of inserts in
  // flight, which can never be the entry it ends
  order_probe_t report_ord;

  always_comb begin
    report_ord = probe_ord;
    if (s1_ref_end) begin
      report_ord.tentative = 1'b0;
      report_ord.owner_tag = '0;
      if (!probe_ord.found) begin
        report_ord.loc  = '0;
        report_ord.attr = '0;
      end
    end
  end

  // A claim of a key that is live or already claimed in flight: a report
  // behind it cannot tell the old entry's price from the new one early
  assign claim_shared = s1_claim_req && (probe_ord.found || probe_ord.tentative);
  assign claim_live   = s1_claim_req && probe_ord.found && !probe_ord.tentative;

  // Instrument and account of the op
  logic s1_instr_found;
  logic [INSTR_INDEX_W-1:0] s1_instrument;
  logic s1_account_found;
  logic [ACCOUNT_W-1:0] s1_account;
  logic s1_buy;

  always_comb begin
    logic target_found;
    logic ord_named;
    ord_named = report_ord.found || report_ord.tentative;
    target_found = ord_named || probe_orig.found || probe_orig.tentative;
    s1_instr_found = symbol_found;
    s1_instrument = INSTR_INDEX_W'(symbol_index);
    s1_account_found = account_found;
    s1_account = account_index;
    s1_buy = side_is_buy(s1_op.side);
    if (s1_host) begin
      s1_instr_found = 1'b0;
      s1_instrument = cmd_r.index[INSTR_INDEX_W-1:0];
      s1_account = cmd_r.index[ACCOUNT_W-1:0];
      s1_account_found = 1'b0;
      case (cmd_r.op)
        CMD_ORDER_INSERT: begin
          s1_instrument = cmd_r.data[6*32+:INSTR_INDEX_W];
          s1_instr_found = (cmd_r.data[6*32+:32] < 32'(INSTRUMENTS));
          s1_account = cmd_r.data[5*32+:ACCOUNT_W];
          s1_account_found = (cmd_r.data[5*32+8+:24] == '0);
          s1_buy = side_is_buy(cmd_r.data[7*32+:8]);
        end
        CMD_ORDER_READ, CMD_ORDER_END: begin
          s1_instrument = probe_ord.attr.instrument;
          s1_account = probe_ord.attr.account;
          s1_buy = probe_ord.attr.buy;
        end
        default: ;
      endcase
    end else if (s1_op.msg_type == MT_REPLACE && s1_op.dir == DIR_CLIENT) begin
      s1_instr_found = probe_orig.found || probe_orig.tentative;
      s1_instrument = probe_orig.attr.instrument;
      s1_account_found = s1_instr_found;
      s1_account = probe_orig.attr.account;
      s1_buy = probe_orig.attr.buy;
    end else if (s1_op.dir == DIR_EXCHANGE) begin
      // An order still being inserted carries its own account, instrument and
      // side. A pending-replace report (150=E) acts on its 41.
      if (s1_op.exec_type == "E" && (probe_orig.found || probe_orig.tentative)) begin
        ord_named = 1'b0;
      end
      s1_instr_found = target_found;
      s1_instrument = ord_named ? report_ord.attr.instrument : probe_orig.attr.instrument;
      s1_account_found = target_found;
      s1_account = ord_named ? report_ord.attr.account : probe_orig.attr.account;
      s1_buy = ord_named ? report_ord.attr.buy : probe_orig.attr.buy;
    end
    claim_attr = '0;
    claim_attr.account = s1_account;
    claim_attr.instrument = s1_instrument;
    claim_attr.buy = s1_buy;
  end

  // Stage 2
  logic   s2_valid;
  logic   s2_risk;
  logic   s2_host;
  issue_t s2_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid <= 1'b0;
      s2_risk  <= 1'b0;
      s2_host  <= 1'b0;
      s2_issue <= '0;
    end else begin
      s2_valid <= s1_valid;
      s2_risk  <= s1_risk;
      s2_host  <= s1_host;
      if (s1_valid) begin
        s2_issue.tag <= s1_tag;
        s2_issue.host <= s1_host;
        s2_issue.cmd <= s1_host ? cmd_r.op : CMD_NOP;
        s2_issue.dir <= s1_op.dir;
        s2_issue.session <= s1_op.session;
        s2_issue.msg_type <= s1_op.msg_type;
        s2_issue.malformed <= s1_op.malformed;
        s2_issue.poss_dup <= s1_op.poss_dup;
        s2_issue.gap_fill <= s1_op.gap_fill;
        s2_issue.side <= s1_op.side;
        s2_issue.ord_type <= s1_op.ord_type;
        s2_issue.exec_type <= s1_op.exec_type;
        s2_issue.cxl_rej_to <= s1_op.cxl_rej_to;
        s2_issue.msg_type_str <= s1_op.msg_type_str;
        s2_issue.cl_ord_id <= s1_op.cl_ord_id;
        s2_issue.orig_cl_ord_id <= s1_op.orig_cl_ord_id;
        s2_issue.symbol <= s1_op.symbol;
        s2_issue.credit <= s1_credit;
        s2_issue.instr_found <= s1_instr_found;
        s2_issue.instrument <= s1_instrument;
        s2_issue.account_found <= s1_account_found;
        s2_issue.account <= s1_account;
        s2_issue.buy <= s1_buy;
        s2_issue.ord <= report_ord;
        s2_issue.orig <= probe_orig;
        s2_issue.claim <= claim;
        s2_issue.variant_slot <= s1_variant_slot;
      end
    end
  end

  // Instrument entries
  logic entry_we;
  logic [INSTR_W-1:0] entry_waddr;
  logic [ENTRY_W-1:0] entry_wdata;
  logic [ENTRY_W-1:0] entry_rdata;
  instr_entry_t cmd_entry;
  logic instr_index_ok;

  assign instr_index_ok = (cmd_r.index < CMD_INDEX_W'(INSTRUMENTS));

  always_comb begin
    cmd_entry = '0;
    cmd_entry.tick = cmd_r.data[0+:PRICE_W];
    cmd_entry.lot = cmd_r.data[64+:QTY_W];
    cmd_entry.multiplier = cmd_r.data[128+:MULT_W];
    cmd_entry.band = cmd_r.data[144+:BAND_W];
    cmd_entry.ref_price = cmd_r.data[160+:PRICE_W];
    cmd_entry.max_qty = cmd_r.data[224+:QTY_W];
    cmd_entry.position_limit = cmd_r.data[288+:QTY_W];
  end

  assign entry_we = sweep_valid ? (sweep_count_r < SWEEP_W'(INSTRUMENTS)) :
      (s2_valid && s2_host && s2_issue.cmd == CMD_INSTR_WRITE && instr_index_ok);
  assign entry_waddr = sweep_valid ? sweep_count_r[INSTR_W-1:0] : cmd_r.index[INSTR_W-1:0];
  assign entry_wdata = sweep_valid ? '0 : {cmd_entry, tick_recip_r, lot_recip_r};

  alb_ram_1r1w #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(ENTRY_W)
  ) u_entries (
      .i_clk  (i_clk),
      .i_re   (s2_valid),
      .i_raddr(s2_issue.instrument[INSTR_W-1:0]),
      .o_rdata(entry_rdata),
      .i_we   (entry_we),
      .i_waddr(entry_waddr),
      .i_wdata(entry_wdata)
  );

  // A report that falls back from its 11 to its 41 needs the multiplier of
  // the 41's instrument as well, so the multipliers are kept a second time
  logic [MULT_W-1:0] orig_multiplier;

  alb_ram_1r1w #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(MULT_W)
  ) u_orig_multipliers (
      .i_clk  (i_clk),
      .i_re   (s2_valid),
      .i_raddr(s2_issue.orig.attr.instrument[INSTR_W-1:0]),
      .o_rdata(orig_multiplier),
      .i_we   (entry_we),
      .i_waddr(entry_waddr),
      .i_wdata(sweep_valid ? '0 : cmd_entry.multiplier)
  );

  // Stage 3
  logic   s3_valid;
  logic   s3_risk;
  issue_t s3_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid <= 1'b0;
      s3_risk  <= 1'b0;
      s3_issue <= '0;
    end else begin
      s3_valid <= s2_valid;
      s3_risk  <= s2_risk;
      if (s2_valid) begin
        s3_issue <= s2_issue;
      end
    end
  end

  issue_t s3_out;

  always_comb begin
    s3_out = s3_issue;
    {s3_out.entry, s3_out.tick_recip, s3_out.lot_recip} = entry_rdata;
    s3_out.orig_multiplier = orig_multiplier;
    s3_out.ref_end = s3_ref_end;
    s3_out.ref_seq = s3_ref_end ? s3_ref_seq : '0;
    s3_out.ref_epoch = s3_ref_end ? ref_epoch_r[2] : '0;
  end

  // The op leaves with the instrument entry straight from the RAM register
  assign o_issue_valid = s3_risk;
  assign o_issue = s3_out;

  // Answers to lookup commands
  host_rsp_t rsp_nxt;
  logic rsp_valid_nxt;
  logic [SYMBOL_SLOT_W-1:0] read_symbol_slot;
  logic [ACCOUNT_SLOT_W-1:0] read_account_slot;

  assign read_symbol_slot  = symbol_slot[cmd_r.data[0]][cmd_r.data[1]];
  assign read_account_slot = account_slot[cmd_r.data[0]][cmd_r.data[1]];

  always_comb begin
    rsp_valid_nxt = 1'b0;
    rsp_nxt = '0;
    // Slot commands answer from stage 1 and INSTR_READ from stage 3. The risk
    // unit answers INSTR_WRITE.
    if (s1_valid && s1_host && cmd_r.op inside {CMD_SYMBOL_SLOT_WR, CMD_ACCOUNT_SLOT_WR}) begin
      rsp_valid_nxt = 1'b1;
      rsp_nxt.status = ((cmd_r.op == CMD_SYMBOL_SLOT_WR) ? symbol_index_ok : account_index_ok) ?
          CST_OK : CST_REFUSED;
    end
    if (s1_valid && s1_host && cmd_r.op inside {CMD_SYMBOL_SLOT_RD, CMD_ACCOUNT_SLOT_RD}) begin
      rsp_valid_nxt = 1'b1;
      if (cmd_r.op == CMD_SYMBOL_SLOT_RD) begin
        rsp_nxt.status = (cmd_r.index < CMD_INDEX_W'(SYMBOL_BUCKETS)) ? CST_OK : CST_REFUSED;
        rsp_nxt.data[2] = read_symbol_slot[SYMBOL_SLOT_W-1];
        rsp_nxt.data[32+:INSTR_W] = read_symbol_slot[SYMBOL_CHARS*8+:INSTR_W];
        rsp_nxt.data[64+:SYMBOL_CHARS*8] = read_symbol_slot[SYMBOL_CHARS*8-1:0];
      end else begin
        rsp_nxt.status = (cmd_r.index < CMD_INDEX_W'(ACCOUNT_BUCKETS)) ? CST_OK : CST_REFUSED;
        rsp_nxt.data[2] = read_account_slot[ACCOUNT_SLOT_W-1];
        rsp_nxt.data[32+:ACCOUNT_W] = read_account_slot[ACCOUNT_CHARS*8+:ACCOUNT_W];
        rsp_nxt.data[64+:ACCOUNT_CHARS*8] = read_account_slot[ACCOUNT_CHARS*8-1:0];
      end
      if (rsp_nxt.status != CST_OK) rsp_nxt.data = '0;
    end
    if (s3_valid && s3_issue.host && s3_issue.cmd == CMD_INSTR_READ) begin
      rsp_valid_nxt  = 1'b1;
      rsp_nxt.status = instr_index_ok ? CST_OK : CST_REFUSED;
      if (instr_index_ok) begin
        rsp_nxt.data[0+:PRICE_W] = s3_out.entry.tick;
        rsp_nxt.data[64+:QTY_W] = s3_out.entry.lot;
        rsp_nxt.data[128+:MULT_W] = s3_out.entry.multiplier;
        rsp_nxt.data[144+:BAND_W] = s3_out.entry.band;
        rsp_nxt.data[160+:PRICE_W] = s3_out.entry.ref_price;
        rsp_nxt.data[224+:QTY_W] = s3_out.entry.max_qty;
        rsp_nxt.data[288+:QTY_W] = s3_out.entry.position_limit;
        rsp_nxt.data[352+:RECIP_W] = s3_out.tick_recip;
        rsp_nxt.data[416+:RECIP_W] = s3_out.lot_recip;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_valid <= 1'b0;
      o_rsp <= '0;
    end else begin
      o_rsp_valid <= rsp_valid_nxt;
      if (rsp_valid_nxt) begin
        o_rsp <= rsp_nxt;
      end
    end
  end

  // Fields of the op that the risk unit takes from the number record instead
  logic unused_op;

  assign unused_op = ^{s1_op.garbled, s1_op.ord_status, s1_op.account, s1_op.ref_wait,
                       s1_op.cl_ord_id_hash, s1_op.orig_cl_ord_id_hash, s1_op.symbol_hash,
                       s1_op.account_hash, probe_ord.attr.order_index, probe_orig.attr.order_index};

  // Counters owned here
  function automatic logic [COUNTERS-1:0] counter_bit(input counter_e counter);
    return COUNTERS'(1) << counter;
  endfunction

  assign o_cnt_inc = (stash_insert ? counter_bit(
      CNT_STASH_INSERTS
  ) : '0) | (relocation ? counter_bit(
      CNT_RELOCATIONS
  ) : '0);


endmodule
