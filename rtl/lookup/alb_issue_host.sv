// Host command slot of the issue stage, with the tick and lot reciprocals
// that an INSTR_WRITE needs before it issues
module alb_issue_host
  import alb_ptr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_cmd_valid,
    input host_cmd_t i_cmd,
    input logic      i_host_issue,

    output logic                    o_pending,
    output host_cmd_t               o_cmd,
    output logic                    o_lookup,
    output logic      [        1:0] o_recip_ready,
    output logic      [RECIP_W-1:0] o_tick_recip,
    output logic      [RECIP_W-1:0] o_lot_recip,
    output op_t                     o_host_op
);

  logic cmd_pending_r;
  host_cmd_t cmd_r;
  logic cmd_is_lookup;
  logic recip_start_r;
  logic [1:0] recip_done;
  logic [1:0] recip_ready_r;
  logic [1:0][RECIP_W-1:0] recip;
  logic [1:0] recip_busy;
  logic [RECIP_W-1:0] tick_recip_r;
  logic [RECIP_W-1:0] lot_recip_r;

  function automatic logic is_lookup_cmd(input cmd_e op);
    return op inside {CMD_INSTR_WRITE, CMD_INSTR_READ, CMD_SYMBOL_SLOT_WR, CMD_SYMBOL_SLOT_RD,
                      CMD_ACCOUNT_SLOT_WR, CMD_ACCOUNT_SLOT_RD};
  endfunction

  function automatic logic is_pipe_cmd(input cmd_e op);
    return op inside {CMD_ACCOUNT_WRITE, CMD_ACCOUNT_READ, CMD_GROSS_CLEAR, CMD_POSITION_READ,
                      CMD_ORDER_INSERT, CMD_ORDER_READ, CMD_ORDER_END, CMD_SESSION_WRITE,
                      CMD_SESSION_READ};
  endfunction

  assign cmd_is_lookup = is_lookup_cmd(cmd_r.op);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_pending_r <= 1'b0;
      cmd_r <= '0;
      recip_start_r <= 1'b0;
      recip_ready_r <= '0;
    end else begin
      recip_start_r <= 1'b0;
      if (i_cmd_valid && (is_lookup_cmd(i_cmd.op) || is_pipe_cmd(i_cmd.op))) begin
        cmd_pending_r <= 1'b1;
        cmd_r <= i_cmd;
        recip_ready_r <= '0;
        recip_start_r <= (i_cmd.op == CMD_INSTR_WRITE);
      end else if (i_host_issue) begin
        cmd_pending_r <= 1'b0;
      end
      for (int unit = 0; unit < 2; unit++) begin
        if (recip_done[unit]) begin
          recip_ready_r[unit] <= 1'b1;
        end
      end
    end
  end

  // Tick and lot reciprocals
  for (genvar unit = 0; unit < 2; unit++) begin : g_recip
    alb_recip_div u_recip (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_start  (recip_start_r),
        .i_divisor((unit == 0) ? cmd_r.data[63:0] : {16'd0, cmd_r.data[64+:QTY_W]}),
        .o_busy   (recip_busy[unit]),
        .o_done   (recip_done[unit]),
        .o_recip  (recip[unit])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_recip_r <= '0;
      lot_recip_r  <= '0;
    end else begin
      if (recip_done[0]) tick_recip_r <= recip[0];
      if (recip_done[1]) lot_recip_r <= recip[1];
    end
  end

  // Host op as a pipeline op
  op_t host_op;

  always_comb begin
    host_op = '0;
    host_op.dir = DIR_CLIENT;
    host_op.session = cmd_r.index[SESSION_W-1:0];
    host_op.cl_ord_id = cmd_r.data[CLORDID_CHARS*8-1:0];
    for (int way = 0; way < 2; way++) begin
      host_op.cl_ord_id_hash[way] = h3_hash(HT_ORDER, 1'(way),
                                            order_key_of(host_op.session, host_op.cl_ord_id));
      host_op.orig_cl_ord_id_hash[way] = host_op.cl_ord_id_hash[way];
    end
    host_op.orig_cl_ord_id = host_op.cl_ord_id;
  end

  assign o_pending = cmd_pending_r;
  assign o_cmd = cmd_r;
  assign o_lookup = cmd_is_lookup;
  assign o_recip_ready = recip_ready_r;
  assign o_tick_recip = tick_recip_r;
  assign o_lot_recip = lot_recip_r;
  assign o_host_op = host_op;

`ifndef SYNTHESIS
  a_recip_idle_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_start_r |-> (recip_busy == '0))
  else $error("alb_issue_host: reciprocal started while busy");
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_cmd_valid && (is_lookup_cmd(
      i_cmd.op
  ) || is_pipe_cmd(
      i_cmd.op
  ))) |-> !cmd_pending_r)
  else $error("alb_issue_host: command arrived while one is pending");
`endif

endmodule
