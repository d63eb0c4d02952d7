// RAM wrappers against a plain array model, in three shapes
module tb_ram;
  logic clk = 0; always #1 clk = ~clk;
  // 1rw big wide, big narrow, small; 1r1w big, small
  logic en, we; logic [9:0] a; logic [299:0] wd, rd; logic [12:0] a2; logic [19:0] wd2, rd2;
  logic re3, we3; logic [5:0] ra3, wa3; logic [199:0] wd3, rd3;
  alb_ram_1rw #(.DEPTH(1024),.WIDTH(300)) u1(.i_clk(clk),.i_en(en),.i_we(we),.i_addr(a),.i_wdata(wd),.o_rdata(rd));
  alb_ram_1rw #(.DEPTH(8192),.WIDTH(20)) u2(.i_clk(clk),.i_en(en),.i_we(we),.i_addr(a2),.i_wdata(wd2),.o_rdata(rd2));
  alb_ram_1r1w #(.DEPTH(64),.WIDTH(200)) u3(.i_clk(clk),.i_re(re3),.i_raddr(ra3),.o_rdata(rd3),.i_we(we3),.i_waddr(wa3),.i_wdata(wd3));
  logic [299:0] m1[1024]; logic [19:0] m2[8192]; logic [199:0] m3[64];
  int errors = 0, checks = 0;
  initial begin
    en = 0; we = 0; re3 = 0; we3 = 0;
    for (int i = 0; i < 1024; i++) begin
      @(negedge clk); en = 1; we = 1; a = i; a2 = 13'(i*8+3); wd = {10{30'($urandom)}}; wd2 = 20'($urandom);
      m1[i] = wd; m2[a2] = wd2;
      re3 = 0; we3 = 1; wa3 = 6'(i); wd3 = {7{30'($urandom)}}; m3[wa3] = wd3;
    end
    @(negedge clk); we = 0; we3 = 0;
    for (int i = 0; i < 1024; i++) begin
      @(negedge clk); en = 1; we = 0; a = 10'(i*7); a2 = 13'(((i*7)%1024)*8+3); re3 = 1; ra3 = 6'(i);
      @(negedge clk); en = 0; re3 = 0;
      checks += 3;
      if (rd !== m1[a]) errors++;
      if (rd2 !== m2[a2]) errors++;
      if (rd3 !== m3[ra3]) errors++;
    end
    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end
endmodule
