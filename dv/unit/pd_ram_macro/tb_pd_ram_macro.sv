module tb_pd_ram_macro;

  tb_pd_ram u_tb ();

endmodule
