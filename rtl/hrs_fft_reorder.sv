// ----------------------------------------------------------------------------
// hrs_fft_reorder.sv : bit-reversed to natural order, two banks
// ----------------------------------------------------------------------------

module hrs_fft_reorder #(
    parameter int N_LANES = 2,
    parameter int LOG2_NMAX = 11,
    parameter int LOG2_NMIN = hrs_pkg::MIN_LOG2N,
    parameter int WIDTH = 33,
    parameter int SIZE_W = 2
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               be_en,
    input  logic                               reorder_in_valid,
    input  logic                               reorder_in_first,
    input  logic                               reorder_in_last,
    input  logic [ SIZE_W-1:0]                 reorder_in_size,
    input  logic [N_LANES-1:0][1:0][WIDTH-1:0] reorder_in_data,
    output logic                               reorder_in_bank,
    output logic                               reorder_out_valid,
    output logic                               reorder_out_first,
    output logic                               reorder_out_last,
    output logic                               reorder_out_bank,
    output logic [N_LANES-1:0][1:0][WIDTH-1:0] reorder_out_data,
    output logic                               reorder_bank_clash,
    output logic                               reorder_read_overlap
);

  localparam int ADDR_W = LOG2_NMAX;
  localparam int DEPTH = 1 << LOG2_NMAX;
  localparam int WORD_W = N_LANES * 2 * WIDTH;
  localparam int N_BANKS = 2;

  logic [ ADDR_W-1:0]             write_count_q;
  logic [ ADDR_W-1:0]             write_pos;
  logic [ ADDR_W-1:0]             write_reversed;
  logic                           write_bank_q;
  logic                           write_valid_w1;
  logic                           write_last_w1;
  logic                           write_bank_w1;
  logic [ SIZE_W-1:0]             write_size_w1;
  logic [ ADDR_W-1:0]             write_addr_w1;
  logic [ WORD_W-1:0]             write_data_w1;
  logic                           read_active_q;
  logic [ ADDR_W-1:0]             read_addr_q;
  logic [ ADDR_W-1:0]             read_last_addr_q;
  logic                           read_bank_q;
  logic                           read_start;
  logic                           read_valid_s1;
  logic                           read_first_s1;
  logic                           read_last_s1;
  logic                           read_bank_s1;

  logic [N_BANKS-1:0]             bank_write;
  logic [N_BANKS-1:0]             bank_read;
  logic [N_BANKS-1:0][WORD_W-1:0] bank_rdata;

  // ==========================================================================
  // Write side, bit-reversed address of the sample's own size
  // ==========================================================================

  assign write_pos = reorder_in_first ? '0 : write_count_q;

  always_comb begin
    for (int b = 0; b < ADDR_W; b++) begin
      write_reversed[b] = write_pos[ADDR_W-1-b];
    end
  end

  // Each block takes the other bank
  assign reorder_in_bank = reorder_in_first ? ~write_bank_q : write_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q <= '0;
      write_bank_q  <= 1'b1;
    end else if (be_en) begin
      write_count_q <= write_pos + ADDR_W'(1);
      write_bank_q  <= reorder_in_bank;
    end
  end

  // Write register
  // The address and bank are registered ahead of the RAM, whose address
  // pins load the bit reversal of every column of macros.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_w1 <= 1'b0;
      write_last_w1  <= 1'b0;
      write_bank_w1  <= 1'b0;
      write_size_w1  <= '0;
      write_addr_w1  <= '0;
    end else if (be_en) begin
      write_valid_w1 <= reorder_in_valid;
      write_last_w1  <= reorder_in_valid && reorder_in_last;
      write_bank_w1  <= reorder_in_bank;
      write_size_w1  <= reorder_in_size;
      write_addr_w1  <= write_reversed >> (LOG2_NMAX - LOG2_NMIN - int'(reorder_in_size));
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      write_data_w1 <= reorder_in_data;
    end
  end

  // ==========================================================================
  // Read side, natural order
  // ==========================================================================

  // Reading starts on the advance after the last write, so a bank is free
  // again exactly one block later and back-to-back blocks never share one.
  assign read_start = write_valid_w1 && write_last_w1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q    <= 1'b0;
      read_addr_q      <= '0;
      read_last_addr_q <= '0;
      read_bank_q      <= 1'b0;
    end else if (be_en) begin
      if (read_start) begin
        read_active_q    <= 1'b1;
        read_addr_q      <= '0;
        read_last_addr_q <= ADDR_W'((1 << (LOG2_NMIN + int'(write_size_w1))) - 1);
        read_bank_q      <= write_bank_w1;
      end else if (read_active_q) begin
        read_active_q <= read_addr_q != read_last_addr_q;
        read_addr_q   <= read_addr_q + ADDR_W'(1);
      end
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_bank
    assign bank_write[bank] = write_valid_w1 && write_bank_w1 == 1'(bank);
    assign bank_read[bank]  = read_active_q && read_bank_q == 1'(bank);

    hrs_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk      (clk),
        .ram_en   (be_en && (bank_write[bank] || bank_read[bank])),
        .ram_we   (bank_write[bank]),
        .ram_addr (bank_write[bank] ? write_addr_w1 : read_addr_q),
        .ram_wdata(write_data_w1),
        .ram_rdata(bank_rdata[bank])
    );
  end

  assign reorder_bank_clash   = |(bank_write & bank_read);

  // A read may only start while the one before reads its last address
  assign reorder_read_overlap = read_start && read_active_q && read_addr_q != read_last_addr_q;

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1     <= 1'b0;
      read_first_s1     <= 1'b0;
      read_last_s1      <= 1'b0;
      read_bank_s1      <= 1'b0;
      reorder_out_valid <= 1'b0;
      reorder_out_first <= 1'b0;
      reorder_out_last  <= 1'b0;
      reorder_out_bank  <= 1'b0;
    end else if (be_en) begin
      read_valid_s1     <= read_active_q;
      read_first_s1     <= read_active_q && read_addr_q == '0;
      read_last_s1      <= read_active_q && read_addr_q == read_last_addr_q;
      read_bank_s1      <= read_bank_q;
      reorder_out_valid <= read_valid_s1;
      reorder_out_first <= read_first_s1;
      reorder_out_last  <= read_last_s1;
      reorder_out_bank  <= read_bank_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (be_en) begin
      reorder_out_data <= bank_rdata[read_bank_s1];
    end
  end

endmodule
