// ----------------------------------------------------------------------------
// hrs_frame_regs_log_checker.sv : frame error log parking assertions
// ----------------------------------------------------------------------------

module hrs_frame_regs_log_checker
  import hrs_frame_pkg::*;
#(
    parameter int LOG_PTR_W   = 4,
    parameter int LOG_COUNT_W = 5
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [FP_LOG_DEPTH-1:0] entry_fill,
    input logic [FP_LOG_DEPTH-1:0] park_fill,
    input logic                    park_write,
    input logic [   LOG_PTR_W-1:0] park_slot,
    input logic [   LOG_PTR_W-1:0] rd_ptr,
    input logic [   LOG_PTR_W-1:0] wr_ptr,
    input logic [ LOG_COUNT_W-1:0] count
);

  // ==========================================================================
  // Parked head record
  // ==========================================================================

  park_full_log_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_write |-> count == LOG_COUNT_W'(FP_LOG_DEPTH))
  else $error("%m: parked record written to a log that is not full");

  park_newest_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_write |-> park_slot == wr_ptr - LOG_PTR_W'(1) && park_slot != rd_ptr)
  else $error("%m: parked record not written to the newest entry");

  park_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_fill & park_fill) == '0)
  else $error("%m: parked record and a new record written to one entry");

  park_written_c :
  cover property (@(posedge clk) disable iff (!rst_n) park_write);

endmodule

bind hrs_frame_regs_log hrs_frame_regs_log_checker #(
    .LOG_PTR_W  (LOG_PTR_W),
    .LOG_COUNT_W(LOG_COUNT_W)
) log_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .entry_fill(entry_fill),
    .park_fill (park_fill),
    .park_write(park_write_q),
    .park_slot (park_slot_q),
    .rd_ptr    (rd_ptr_q),
    .wr_ptr    (wr_ptr_q),
    .count     (count_q)
);
