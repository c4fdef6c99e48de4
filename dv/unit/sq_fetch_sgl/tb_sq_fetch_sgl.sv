// The cbg_sq_fetch testbench with SGL support built in
module tb_sq_fetch_sgl;

  tb_sq_fetch #(.Sgl(1)) u_tb ();

endmodule
