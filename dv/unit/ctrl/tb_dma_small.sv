// ----------------------------------------------------------------------------
// tb_dma_small.sv : output DMA test, small build
// ----------------------------------------------------------------------------

module tb_dma_small;
  tb_dma #(
      .N_CHANNELS(4),
      .N_LANES   (1),
      .LOG2_NMAX (10)
  ) tb ();
endmodule
