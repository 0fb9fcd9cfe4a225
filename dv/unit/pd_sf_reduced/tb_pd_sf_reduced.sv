// the pd_sf bench at the sizes of PD_REDUCED, at which the unit is laid out
module tb_pd_sf_reduced;

  tb_pd_sf u_bench ();

endmodule
