// ----------------------------------------------------------------------------
// hrs_cell_band_checker.sv : DDMA band choice row and read assertions
// ----------------------------------------------------------------------------

module hrs_cell_band_checker
  import hrs_frame_pkg::*;
  import hrs_cell_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   power_band_row_end,
    input logic                   power_band_row_half,
    input logic [CELL_HALVES-1:0] pending_q,
    input logic                   start,
    input logic                   busy_q,
    input logic                   issue_q,
    input logic                   half_q,
    input logic [  LOG2B_MAX-1:0] runs_q,
    input logic [  LOG2B_MAX-1:0] slots_q,
    input logic [  LOG2B_MAX-1:0] band_last_q,
    input logic [BAND_CELL_W-1:0] cell_last_q,
    input logic                   band_power_acc_read,
    input logic                   band_power_acc_half,
    input logic                   valid_f3,
    input logic [BAND_CELL_W-1:0] cell_f3,
    input logic [     BAND_W-1:0] band_f3,
    input logic                   band_cell_beat_valid,
    input logic                   band_cell_beat_row_end,
    input logic                   band_cell_beat_half,
    input logic                   valid_c2,
    input logic                   run_c2_run,
    input logic                   run_c2_first,
    input logic                   code_c2_code,
    input logic                   code_c2_first,
    input logic [W_POWER_SUM-1:0] run_c2,
    input logic [W_POWER_SUM-1:0] run_best_q,
    input logic [W_POWER_SUM-1:0] code_c2,
    input logic [W_POWER_SUM-1:0] code_best_q,
    input logic                   valid_f2,
    input logic [W_POWER_SUM-1:0] power_f2,
    input logic [W_POWER_SUM-1:0] code_f2,
    input logic                   run_wins
);

  // ==========================================================================
  // Rows
  // ==========================================================================

  pending_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      power_band_row_end |-> !pending_q[power_band_row_half] &&
      !(busy_q && half_q == power_band_row_half))
  else $error("%m: DDMA row ends in half %0d, whose band choice is not done", power_band_row_half);

  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_q)
  else $error("%m: band choice started while busy");

  // E = B - T and T run from 1 to B - 1, so every tap is inside the delay
  // line
  row_params_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_q |-> runs_q != '0 && slots_q != '0 &&
      int'(runs_q) + int'(slots_q) == int'(band_last_q) + 1)
  else $error("%m: E %0d and T %0d with B - 1 = %0d", runs_q, slots_q, band_last_q);

  acc_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_power_acc_read |-> busy_q && band_power_acc_half == half_q)
  else $error("%m: bin power read outside a band choice");

  // ==========================================================================
  // Results
  // ==========================================================================

  // One BAND a cell in cell order, then one power beat with row_end
  logic [BAND_CELL_W:0] cells_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_q <= '0;
    end else if (start) begin
      cells_q <= '0;
    end else if (valid_f3) begin
      cells_q <= cells_q + 1'b1;
    end
  end

  band_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_f3 |-> busy_q && cell_f3 == BAND_CELL_W'(cells_q) &&
      band_f3 <= BAND_W'(band_last_q) && int'(cells_q) <= int'(cell_last_q))
  else $error("%m: BAND %0d of cell %0d out of order or range", band_f3, cell_f3);

  row_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_cell_beat_valid && band_cell_beat_row_end |->
      int'(cells_q) == int'(cell_last_q) + 1 && band_cell_beat_half == half_q)
  else $error("%m: row done after %0d of %0d cells", cells_q, int'(cell_last_q) + 1);

  // A row of one cell a band, W = 1
  ddma_one_cell_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      band_cell_beat_valid && band_cell_beat_row_end && cell_last_q == '0);

  waiting_row_c :
  cover property (@(posedge clk) disable iff (!rst_n) busy_q && pending_q != '0);

  // A later run, wrapped run or the wrapped choice equal to the least kept,
  // which the smallest start must win
  ddma_tie_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      (valid_c2 && run_c2_run && !run_c2_first && run_c2 == run_best_q) ||
      (valid_c2 && code_c2_code && !code_c2_first && code_c2 == code_best_q) ||
      (valid_f2 && runs_q != LOG2B_MAX'(1) && power_f2 == code_f2));

  // The least run wraps past band B - 1
  band_wrap_c :
  cover property (@(posedge clk) disable iff (!rst_n) valid_f2 && !run_wins);

endmodule

bind hrs_cell_band hrs_cell_band_checker band_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .power_band_row_end    (power_band_row_end),
    .power_band_row_half   (power_band_row_half),
    .pending_q             (pending_q),
    .start                 (start),
    .busy_q                (busy_q),
    .issue_q               (issue_q),
    .half_q                (half_q),
    .runs_q                (runs_q),
    .slots_q               (slots_q),
    .band_last_q           (band_last_q),
    .cell_last_q           (cell_last_q),
    .band_power_acc_read   (band_power_acc_read),
    .band_power_acc_half   (band_power_acc_half),
    .valid_f3              (valid_f3),
    .cell_f3               (cell_f3),
    .band_f3               (band_f3),
    .band_cell_beat_valid  (band_cell_beat_valid),
    .band_cell_beat_row_end(band_cell_beat.row_end),
    .band_cell_beat_half   (band_cell_beat.half),
    .valid_c2              (valid_c2),
    .run_c2_run            (tag_c2.run),
    .run_c2_first          (tag_c2.run_first),
    .code_c2_code          (tag_c2.code),
    .code_c2_first         (tag_c2.code_first),
    .run_c2                (run_c2),
    .run_best_q            (run_best_q),
    .code_c2               (code_c2),
    .code_best_q           (code_best_q),
    .valid_f2              (valid_f2),
    .power_f2              (power_f2),
    .code_f2               (code_f2),
    .run_wins              (run_wins)
);
