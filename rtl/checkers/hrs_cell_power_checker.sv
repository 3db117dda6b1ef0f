// ----------------------------------------------------------------------------
// hrs_cell_power_checker.sv : cell buffer accumulator port assertions
// ----------------------------------------------------------------------------

module hrs_cell_power_checker
  import hrs_frame_pkg::*;
  import hrs_cell_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       band_power_acc_read,
    input logic       band_power_acc_half,
    input logic       valid_s1,
    input logic       half_s1,
    input logic       first_block_s1,
    input logic [6:1] valid_stages,
    input logic [6:1] half_stages,
    input logic       valid_s6,
    input logic       ddma_s6,
    input logic       last_block_s6,
    input logic       power_band_row_end
);

  // The band choice reads a finished half, which the power path no longer
  // reads or writes
  band_half_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_power_acc_read |->
      (valid_stages & ~(half_stages ^ {6{band_power_acc_half}})) == '0)
  else $error("%m: bin powers of half %0d read while its row is summed", band_power_acc_half);

  read_port_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_power_acc_read && valid_s1 && !first_block_s1 |-> half_s1 != band_power_acc_half)
  else $error("%m: two reads on the accumulator of half %0d", half_s1);

  ddma_last_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_s6 && ddma_s6 && last_block_s6 ##1 power_band_row_end);

endmodule

bind hrs_cell_power hrs_cell_power_checker power_checker (
    .clk(clk),
    .rst_n(rst_n),
    .band_power_acc_read(band_power_acc_read),
    .band_power_acc_half(band_power_acc_half),
    .valid_s1(valid_s1),
    .half_s1(bin_s1.half),
    .first_block_s1(bin_s1.first_block),
    .valid_stages({valid_s6, valid_s5, valid_s4, valid_s3, valid_s2, valid_s1}),
    .half_stages({bin_s6.half, bin_s5.half, bin_s4.half, bin_s3.half, bin_s2.half, bin_s1.half}),
    .valid_s6(valid_s6),
    .ddma_s6(bin_s6.ddma),
    .last_block_s6(bin_s6.last_block),
    .power_band_row_end(power_band_row_end)
);
