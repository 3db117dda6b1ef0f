// ----------------------------------------------------------------------------
// tb_dma_large.sv : output DMA test, large build
// ----------------------------------------------------------------------------

module tb_dma_large;
  tb_dma #(
      .N_CHANNELS(16),
      .N_LANES   (2),
      .LOG2_NMAX (11)
  ) tb ();
endmodule
