// RAM wrappers built from the macro models
module tb_ram_macro;
  tb_ram u_tb ();
endmodule
