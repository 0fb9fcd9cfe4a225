module tb_pd_mem_ids;

  tb_pd_mem u_tb ();

endmodule
