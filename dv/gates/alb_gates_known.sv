// Control outputs of the synthesized gate are known once it has been reset
module alb_gates_known (
    input logic i_clk,
    input logic i_rst_n,
    input logic s_client_tready,
    input logic m_exchange_tvalid,
    input logic s_exchange_tready,
    input logic m_client_tvalid,
    input logic m_copy_tvalid,
    input logic m_admin_tvalid,
    input logic s_host_tready,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic o_irq,
    input logic m_exchange_tlast,
    input logic m_client_tlast,
    input logic m_copy_tlast,
    input logic m_admin_tlast
);

  // The netlist starts from X, so this flag is X until the first reset edge
  logic reset_seen_r;
  longint unsigned checked;
  longint unsigned unknown_before_reset;
  logic [12:0] controls;
  logic [3:0] valids;
  logic [3:0] tlast_unknown;

  initial begin
    checked = 0;
    unknown_before_reset = 0;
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

  assign valids = {m_exchange_tvalid, m_client_tvalid, m_copy_tvalid, m_admin_tvalid};
  assign tlast_unknown[3] = $isunknown(m_exchange_tlast);
  assign tlast_unknown[2] = $isunknown(m_client_tlast);
  assign tlast_unknown[1] = $isunknown(m_copy_tlast);
  assign tlast_unknown[0] = $isunknown(m_admin_tlast);

  always @(posedge i_clk) begin
    if (reset_seen_r !== 1'b1 && $isunknown(controls)) begin
      unknown_before_reset <= unknown_before_reset + 1;
    end
    if (reset_seen_r === 1'b1 && i_rst_n === 1'b1) begin
      checked <= checked + 1;
      if ($isunknown(controls)) begin
        $error("gates: control output unknown after reset: %b", controls);
      end
      if (|(valids & tlast_unknown)) begin
        $error("gates: tlast unknown while tvalid is asserted");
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
  end

endmodule

bind alb_ptr alb_gates_known u_gates_known (.*);
