// Top-level testbench
module tb;
  import alb_tb_pkg::*;

  parameter int unsigned SESSIONS = 64;
  parameter int unsigned ORDERS = 8192;
  parameter int unsigned INSTRUMENTS = 4096;
  parameter int unsigned PRICE_SCALE = 9;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  alb_stream_if client_in (.clk(clk));
  alb_stream_if exchange_out (.clk(clk));
  alb_stream_if exchange_in (.clk(clk));
  alb_stream_if client_out (.clk(clk));
  alb_stream_if admin (.clk(clk));
  alb_stream_if host_in (.clk(clk));
  alb_stream_if copy_out (.clk(clk));
  alb_axil_if axil (.clk(clk));
  alb_ctrl_if ctrl (.clk(clk));

  alb_ptr #(
      .SESSIONS(SESSIONS),
      .ORDERS(ORDERS),
      .INSTRUMENTS(INSTRUMENTS),
      .PRICE_SCALE(PRICE_SCALE)
  ) dut (
      .i_clk(clk),
      .i_rst_n(ctrl.rst_n),
      .s_client_tvalid(client_in.tvalid),
      .s_client_tready(client_in.tready),
      .s_client_tdata(client_in.tdata),
      .s_client_tkeep(client_in.tkeep),
      .s_client_tlast(client_in.tlast),
      .s_client_tuser(client_in.tuser),
      .m_exchange_tvalid(exchange_out.tvalid),
      .m_exchange_tready(exchange_out.tready),
      .m_exchange_tdata(exchange_out.tdata),
      .m_exchange_tkeep(exchange_out.tkeep),
      .m_exchange_tlast(exchange_out.tlast),
      .m_exchange_tuser(exchange_out.tuser),
      .s_exchange_tvalid(exchange_in.tvalid),
      .s_exchange_tready(exchange_in.tready),
      .s_exchange_tdata(exchange_in.tdata),
      .s_exchange_tkeep(exchange_in.tkeep),
      .s_exchange_tlast(exchange_in.tlast),
      .s_exchange_tuser(exchange_in.tuser),
      .m_client_tvalid(client_out.tvalid),
      .m_client_tready(client_out.tready),
      .m_client_tdata(client_out.tdata),
      .m_client_tkeep(client_out.tkeep),
      .m_client_tlast(client_out.tlast),
      .m_client_tuser(client_out.tuser),
      .m_copy_tvalid(copy_out.tvalid),
      .m_copy_tready(copy_out.tready),
      .m_copy_tdata(copy_out.tdata),
      .m_copy_tkeep(copy_out.tkeep),
      .m_copy_tlast(copy_out.tlast),
      .m_copy_tuser(copy_out.tuser),
      .m_admin_tvalid(admin.tvalid),
      .m_admin_tready(admin.tready),
      .m_admin_tdata(admin.tdata),
      .m_admin_tkeep(admin.tkeep),
      .m_admin_tlast(admin.tlast),
      .s_host_tvalid(host_in.tvalid),
      .s_host_tready(host_in.tready),
      .s_host_tdata(host_in.tdata),
      .s_host_tkeep(host_in.tkeep),
      .s_host_tlast(host_in.tlast),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awprot(3'b000),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_bresp(axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arprot(3'b000),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .o_irq(ctrl.irq)
  );

  alb_env env;

  // Cycle count, advanced between sampling edges
  always @(negedge clk) g_cycle <= g_cycle + 1;

  // Decision probe
  always @(posedge clk) begin
    if (env != null && ctrl.rst_n) begin
      if (dut.u_risk.o_dec_valid[0]) env.on_decision(0);
      if (dut.u_risk.o_dec_valid[1]) env.on_decision(1);
    end
  end

  // Output handshakes hold until accepted
  property held_until_ready(valid, ready, payload);
    @(posedge clk) disable iff (!ctrl.rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  exchange_out_held :
  assert property (held_until_ready(
      exchange_out.tvalid,
      exchange_out.tready,
      {
        exchange_out.tdata, exchange_out.tkeep, exchange_out.tlast, exchange_out.tuser
      }
  ))
  else alb_log::check(0, "exchange out changed before tready");

  client_out_held :
  assert property (held_until_ready(
      client_out.tvalid,
      client_out.tready,
      {
        client_out.tdata, client_out.tkeep, client_out.tlast, client_out.tuser
      }
  ))
  else alb_log::check(0, "client out changed before tready");

  copy_held :
  assert property (held_until_ready(
      copy_out.tvalid, copy_out.tready, {copy_out.tdata, copy_out.tkeep, copy_out.tlast, copy_out.tuser}
  ))
  else alb_log::check(0, "copy port changed before tready");

  admin_held :
  assert property (held_until_ready(
      admin.tvalid, admin.tready, {admin.tdata, admin.tkeep, admin.tlast}
  ))
  else alb_log::check(0, "admin changed before tready");

  write_response_held :
  assert property (held_until_ready(axil.bvalid, axil.bready, axil.bresp))
  else alb_log::check(0, "AXI4-Lite write response dropped before bready");

  read_data_held :
  assert property (held_until_ready(axil.rvalid, axil.rready, {axil.rdata, axil.rresp}))
  else alb_log::check(0, "AXI4-Lite read data dropped before rready");

  initial begin
    alb_test test;
    string   name;
    g_cycle = 0;
    ctrl.rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "example_order";
    env = new(SESSIONS, ORDERS, INSTRUMENTS, PRICE_SCALE);
    env.client_in_vif = client_in;
    env.exchange_in_vif = exchange_in;
    env.exchange_out_vif = exchange_out;
    env.client_out_vif = client_out;
    env.admin_vif = admin;
    env.host_vif = host_in;
    env.copy_vif = copy_out;
    env.axil_vif = axil;
    env.ctrl_vif = ctrl;
    env.build();
    test = create_test(name, env);
    if (test == null) begin
      $error("unknown test %s", name);
      $display("0 passed, 1 failed");
      $finish;
    end
    $display("test %s, SESSIONS %0d ORDERS %0d INSTRUMENTS %0d PRICE_SCALE %0d", name, SESSIONS,
             ORDERS, INSTRUMENTS, PRICE_SCALE);
    env.start();
    env.reset_dut(20);
    test.run();
    env.finish();
  end

  // Reset check. It stands after the initial block, whose random stream a process declared
  // ahead of it would move.
  always @(posedge clk) begin
    if (env != null) env.reset_edge();
  end
endmodule
