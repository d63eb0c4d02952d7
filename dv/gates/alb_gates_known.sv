// Outputs of the synthesized gate are known once it has been reset
module alb_gates_known (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       s_client_tready,
    input logic       m_exchange_tvalid,
    input logic       s_exchange_tready,
    input logic       m_client_tvalid,
    input logic       m_copy_tvalid,
    input logic       m_admin_tvalid,
    input logic       s_host_tready,
    input logic       s_axil_awready,
    input logic       s_axil_wready,
    input logic       s_axil_bvalid,
    input logic       s_axil_arready,
    input logic       s_axil_rvalid,
    input logic       o_irq,
    input logic       m_exchange_tlast,
    input logic       m_client_tlast,
    input logic       m_copy_tlast,
    input logic       m_admin_tlast,
    input logic [7:0] m_exchange_tkeep,
    input logic [7:0] m_client_tkeep,
    input logic [7:0] m_copy_tkeep,
    input logic [7:0] m_admin_tkeep,
    input logic [5:0] m_exchange_tuser,
    input logic [5:0] m_client_tuser,
    input logic [5:0] m_copy_tuser,
    input logic [1:0] s_axil_bresp,
    input logic [1:0] s_axil_rresp
);

  // The netlist starts from X, so this flag is X until the first reset edge
  logic reset_seen_r;
  longint unsigned checked;
  longint unsigned unknown_before_reset;
  longint unsigned beats_seen[4];
  longint unsigned responses_seen[2];
  logic [12:0] controls;
  logic [3:0] valids;
  logic [3:0] tlast_unknown;
  logic [3:0] tkeep_unknown;
  logic [3:0] tuser_unknown;
  logic [1:0] response_valids;
  logic [1:0] response_unknown;
  string stream_names[4] = '{"admin", "copy", "client", "exchange"};

  initial begin
    checked = 0;
    unknown_before_reset = 0;
    beats_seen = '{default: 0};
    responses_seen = '{default: 0};
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  assign controls = {
    s_client_tready,
    m_exchange_tvalid,
    s_exchange_tready,
    m_client_tvalid,
    m_copy_tvalid,
    m_admin_tvalid,
    s_host_tready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    o_irq
  };

  // Stream fields, bit 3 exchange down to bit 0 admin
  assign valids = {m_exchange_tvalid, m_client_tvalid, m_copy_tvalid, m_admin_tvalid};
  assign tlast_unknown = {
    $isunknown(m_exchange_tlast),
    $isunknown(m_client_tlast),
    $isunknown(m_copy_tlast),
    $isunknown(m_admin_tlast)
  };
  assign tkeep_unknown = {
    $isunknown(m_exchange_tkeep),
    $isunknown(m_client_tkeep),
    $isunknown(m_copy_tkeep),
    $isunknown(m_admin_tkeep)
  };

  // The admin queue has no tuser
  assign tuser_unknown = {
    $isunknown(m_exchange_tuser), $isunknown(m_client_tuser), $isunknown(m_copy_tuser), 1'b0
  };

  // Write and read responses, bit 1 write
  assign response_valids = {s_axil_bvalid, s_axil_rvalid};
  assign response_unknown = {$isunknown(s_axil_bresp), $isunknown(s_axil_rresp)};

  always @(posedge i_clk) begin
    if (reset_seen_r !== 1'b1 && $isunknown(controls)) begin
      unknown_before_reset <= unknown_before_reset + 1;
    end
    if (reset_seen_r === 1'b1 && i_rst_n === 1'b1) begin
      checked <= checked + 1;
      if ($isunknown(controls)) begin
        $error("gates: control output unknown after reset: %b", controls);
      end

      // Stream fields while tvalid is high
      for (int i = 0; i < 4; i++) begin
        if (valids[i] === 1'b1) begin
          beats_seen[i] <= beats_seen[i] + 1;
          if (tlast_unknown[i]) $error("gates: %s tlast unknown while tvalid is asserted", stream_names[i]);
          if (tkeep_unknown[i]) $error("gates: %s tkeep unknown while tvalid is asserted", stream_names[i]);
          if (tuser_unknown[i]) $error("gates: %s tuser unknown while tvalid is asserted", stream_names[i]);
        end
      end

      // Responses while bvalid or rvalid is high
      if (response_valids[1] === 1'b1) begin
        responses_seen[1] <= responses_seen[1] + 1;
        if (response_unknown[1]) $error("gates: bresp unknown while bvalid is asserted: %b", s_axil_bresp);
      end
      if (response_valids[0] === 1'b1) begin
        responses_seen[0] <= responses_seen[0] + 1;
        if (response_unknown[0]) $error("gates: rresp unknown while rvalid is asserted: %b", s_axil_rresp);
      end
    end
  end

  final begin
    if (checked == 0) begin
      $error("gates: no cycle after reset was checked");
    end
    $display(
        "gates: control outputs checked in %0d cycles after reset (unknown in %0d cycles before it)",
        checked, unknown_before_reset);
    $display(
        "gates: fields checked on %0d exchange, %0d client, %0d copy and %0d admin beats, %0d write and %0d read responses",
        beats_seen[3], beats_seen[2], beats_seen[1], beats_seen[0], responses_seen[1], responses_seen[0]);
  end

endmodule

bind alb_ptr alb_gates_known u_gates_known (.*);
