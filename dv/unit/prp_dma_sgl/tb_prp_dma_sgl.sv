// cbg_prp_dma unit testbench built with SGL on
module tb_prp_dma_sgl;

  tb_prp_dma #(.Sgl(1)) u_tb ();

endmodule
