// ----------------------------------------------------------------------------
// hrs_cell_read_checker.sv : cell buffer read side assertions
// ----------------------------------------------------------------------------

module hrs_cell_read_checker
  import hrs_frame_pkg::*;
  import hrs_cell_pkg::*;
#(
    parameter int OUT_DEPTH   = 4,
    parameter int OUT_COUNT_W = 3,
    parameter int BANK_ADDR_W = 11,
    parameter int N_CHANNELS  = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            1:0] read_state_q,
    input logic                   read_issue,
    input logic                   read_ddma_q,
    input logic [OUT_COUNT_W-1:0] out_pending_q,
    input logic [CELL_HALVES-1:0] read_cell_bank_en,
    input logic [BANK_ADDR_W-1:0] read_cell_bank_addr,
    input logic [  ND_LOG2_W-1:0] read_log2n,
    input logic                   fetch_issue,
    input logic                   band_wait,
    input logic [CELL_HALVES-1:0] read_cell_power_en
);

  localparam logic [1:0] READ_IDLE = 2'd0;

  out_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> out_pending_q < OUT_COUNT_W'(OUT_DEPTH))
  else $error("%m: read issued with %0d beats pending in a queue of %0d", out_pending_q, OUT_DEPTH);

  // BAND fetches come before the power row is read, and only in DDMA rows
  band_fetch_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_issue |-> read_state_q != 2'd3 && read_cell_power_en != '0 &&
      (read_state_q == READ_IDLE || read_ddma_q))
  else $error("%m: BAND fetch in state %0d", read_state_q);

  band_wait_c :
  cover property (@(posedge clk) disable iff (!rst_n) band_wait);

  // Every DDMA read stays inside the N_D C words of the row
  cell_addr_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_cell_bank_en != '0 && read_ddma_q |->
      int'(read_cell_bank_addr) < (N_CHANNELS / 4) << read_log2n)
  else $error("%m: DDMA read of beat %0d in a row of 2^%0d bins", read_cell_bank_addr, read_log2n);

endmodule

bind hrs_cell_read hrs_cell_read_checker #(
    .OUT_DEPTH  (OUT_DEPTH),
    .OUT_COUNT_W(OUT_COUNT_W),
    .BANK_ADDR_W(BANK_ADDR_W),
    .N_CHANNELS (N_CHANNELS)
) read_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .read_state_q       (read_state_q),
    .read_issue         (read_issue),
    .read_ddma_q        (read_ddma_q),
    .out_pending_q      (out_pending_q),
    .read_cell_bank_en  (read_cell_bank_en),
    .read_cell_bank_addr(read_cell_bank_addr),
    .read_log2n         (read_row.log2n),
    .fetch_issue        (fetch_issue),
    .band_wait          (band_wait),
    .read_cell_power_en (read_cell_power_en)
);
