// ----------------------------------------------------------------------------
// hrs_window_checker.sv : window block and table bank assertions
// ----------------------------------------------------------------------------

module hrs_window_checker
  import hrs_pkg::*;
#(
    parameter int LOG2_NMAX = 11
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        be_en,
    input logic          [N_SLOTS-1:0] slot_window_bank,
    input logic                        win_in_valid,
    input hrs_block_sb_t               win_in_sb,
    input logic                        win_out_valid,
    input hrs_block_sb_t               win_out_sb,
    input logic                        win_host_en,
    input logic                        win_host_bank,
    input logic          [        1:0] win_bank_busy
);

  // ==========================================================================
  // Blocks
  // ==========================================================================

  hrs_block_checker u_in_blocks (
      .clk  (clk),
      .rst_n(rst_n),
      .be_en(be_en),
      .valid(win_in_valid),
      .sb   (win_in_sb)
  );

  hrs_block_checker u_out_blocks (
      .clk  (clk),
      .rst_n(rst_n),
      .be_en(be_en),
      .valid(win_out_valid),
      .sb   (win_out_sb)
  );

  log2n_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && win_in_valid |-> win_in_sb.log2n >= LOG2N_W'(MIN_LOG2N)
      && win_in_sb.log2n <= LOG2N_W'(LOG2_NMAX))
  else $error("%m: log2n %0d out of range", win_in_sb.log2n);

  // ==========================================================================
  // Table banks
  // ==========================================================================

  logic chirp_bank;

  assign chirp_bank = slot_window_bank[win_in_sb.slot];

  host_idle_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_host_en |-> !win_bank_busy[win_host_bank])
  else $error("%m: host access to busy window bank %0d", win_host_bank);

  chirp_busy_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && win_in_valid |-> win_bank_busy[chirp_bank])
  else $error("%m: chirp reads window bank %0d not marked busy", chirp_bank);

  one_port_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_en && win_in_valid && win_host_en |-> win_host_bank != chirp_bank)
  else $error("%m: host and chirp meet on window bank %0d", chirp_bank);

endmodule

bind hrs_window hrs_window_checker #(
    .LOG2_NMAX(LOG2_NMAX)
) window_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .be_en           (be_en),
    .slot_window_bank(slot_window_bank),
    .win_in_valid    (win_in_valid),
    .win_in_sb       (win_in_sb),
    .win_out_valid   (win_out_valid),
    .win_out_sb      (win_out_sb),
    .win_host_en     (win_host_en),
    .win_host_bank   (win_host_bank),
    .win_bank_busy   (win_bank_busy)
);
