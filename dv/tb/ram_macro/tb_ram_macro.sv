// RAM wrapper test on the macro build, with the macro models from this folder

module tb_ram_macro;

  tb_ram u_tb ();

endmodule
