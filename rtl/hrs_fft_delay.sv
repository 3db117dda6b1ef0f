// ----------------------------------------------------------------------------
// hrs_fft_delay.sv : fixed-length delay line for the FFT feedback
// ----------------------------------------------------------------------------

module hrs_fft_delay #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 32,
    parameter int FLOP_LIMIT_BITS = 4096
) (
    input  logic             clk,
    // verilator lint_off UNUSEDSIGNAL
    // Only the RAM form has control state
    input  logic             rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             be_en,
    input  logic [WIDTH-1:0] delay_in_data,
    output logic [WIDTH-1:0] delay_out_data
);

  localparam bit USE_RAM = DEPTH * WIDTH > FLOP_LIMIT_BITS;

  generate
    if (!USE_RAM) begin : g_flops

      // ======================================================================
      // Shift register
      // ======================================================================

      logic [WIDTH-1:0] shift_q[DEPTH];

      always_ff @(posedge clk) begin
        if (be_en) begin
          shift_q[0] <= delay_in_data;
          for (int i = 1; i < DEPTH; i++) begin
            shift_q[i] <= shift_q[i-1];
          end
        end
      end

      assign delay_out_data = shift_q[DEPTH-1];

    end else begin : g_ram

      // ======================================================================
      // One-port RAM, two samples per word
      // ======================================================================

      // Even advances read the word at the pointer, odd advances write the
      // pair collected over the last two advances back to the same address.
      // The read word is unpacked through two output flops, which adds two
      // advances, so the RAM rotates over DEPTH/2-1 words to give DEPTH.
      localparam int RAM_DEPTH = DEPTH / 2;
      localparam int WORDS = RAM_DEPTH - 1;
      localparam int ADDR_W = $clog2(RAM_DEPTH);

      logic               phase_q;
      logic [ ADDR_W-1:0] addr_q;
      logic [  WIDTH-1:0] hold_q;
      logic [  WIDTH-1:0] spare_q;
      logic [  WIDTH-1:0] out_q;
      logic [2*WIDTH-1:0] ram_rdata;

      // Phase and pointer
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phase_q <= 1'b0;
          addr_q  <= '0;
        end else if (be_en) begin
          phase_q <= ~phase_q;
          if (phase_q) begin
            addr_q <= (addr_q == ADDR_W'(WORDS - 1)) ? '0 : addr_q + ADDR_W'(1);
          end
        end
      end

      hrs_ram_sp #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(2 * WIDTH)
      ) u_ram (
          .clk      (clk),
          .ram_en   (be_en),
          .ram_we   (phase_q),
          .ram_addr (addr_q),
          .ram_wdata({delay_in_data, hold_q}),
          .ram_rdata(ram_rdata)
      );

      // Pair assembly and unpacking
      always_ff @(posedge clk) begin
        if (be_en) begin
          if (!phase_q) begin
            hold_q <= delay_in_data;
            out_q  <= spare_q;
          end else begin
            out_q   <= ram_rdata[WIDTH-1:0];
            spare_q <= ram_rdata[2*WIDTH-1:WIDTH];
          end
        end
      end

      assign delay_out_data = out_q;

    end
  endgenerate

  // Elaboration checks
  if (USE_RAM && (DEPTH < 4 || DEPTH % 2 != 0)) begin : g_bad_depth
    $error("hrs_fft_delay: a RAM delay needs an even DEPTH of at least 4");
  end

endmodule
