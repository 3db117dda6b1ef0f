// ----------------------------------------------------------------------------
// hrs_fft_delay.sv : fixed-length delay line for the FFT feedback
// ----------------------------------------------------------------------------

module hrs_fft_delay #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 32,
    parameter int TAG_W = 4,
    parameter int FLOP_LIMIT_BITS = 4096
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             be_en,
    input  logic [WIDTH-1:0] delay_in_data,
    input  logic [TAG_W-1:0] delay_in_tag,
    output logic [WIDTH-1:0] delay_out_data,
    output logic [TAG_W-1:0] delay_out_tag
);

  localparam int SAMPLE_W = WIDTH + TAG_W;
  localparam bit USE_RAM = DEPTH * SAMPLE_W > FLOP_LIMIT_BITS;

  generate
    if (!USE_RAM) begin : g_flops

      // ======================================================================
      // Shift registers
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

      // Tags start cleared, so no sample is valid before one has entered
      logic [TAG_W-1:0] tag_q[DEPTH];
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int i = 0; i < DEPTH; i++) begin
            tag_q[i] <= '0;
          end
        end else if (be_en) begin
          tag_q[0] <= delay_in_tag;
          for (int i = 1; i < DEPTH; i++) begin
            tag_q[i] <= tag_q[i-1];
          end
        end
      end

      assign delay_out_data = shift_q[DEPTH-1];
      assign delay_out_tag  = tag_q[DEPTH-1];

    end else begin : g_ram

      // ======================================================================
      // One-port RAM, two samples with their tags per word
      // ======================================================================

      // Even advances read the word at the pointer, odd advances write the
      // pair of the last two advances back to the same address. The read word
      // is unpacked through one output flop, and the RAM holds its read data
      // until its next read, so the second sample of a word is taken from the
      // RAM output one advance after the first. The RAM rotates over
      // DEPTH/2-1 of its words to give a delay of DEPTH.
      localparam int RAM_DEPTH = DEPTH / 2;
      localparam int WORDS = RAM_DEPTH - 1;
      localparam int ADDR_W = $clog2(RAM_DEPTH);

      // Synthesis joins registers that are equal from reset on, which made
      // one phase flop of every delay line drive all their pointers and
      // output selects. Each phase copy is kept apart for that reason.
      (* keep *)logic                  pointer_phase_q;
      (* keep *)logic                  select_phase_q;
      logic                  pointer_last_q;
      logic [    ADDR_W-1:0] addr_q;
      logic [  SAMPLE_W-1:0] hold_q;
      logic [     WIDTH-1:0] out_data_q;
      logic [     TAG_W-1:0] out_tag_q;
      logic [2*SAMPLE_W-1:0] ram_rdata;
      logic [  SAMPLE_W-1:0] pick;
      logic                  filled_q;
      logic                  read_good_q;

      // Phase and pointer
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pointer_phase_q <= 1'b0;
          pointer_last_q  <= WORDS == 1;
          addr_q          <= '0;
        end else if (be_en) begin
          pointer_phase_q <= ~pointer_phase_q;
          if (pointer_phase_q) begin
            addr_q         <= pointer_last_q ? '0 : addr_q + ADDR_W'(1);
            pointer_last_q <= pointer_last_q ? WORDS == 1 : addr_q == ADDR_W'(WORDS - 2);
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          select_phase_q <= 1'b0;
        end else if (be_en) begin
          select_phase_q <= ~select_phase_q;
        end
      end

      hrs_ram_sp #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(2 * SAMPLE_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (be_en),
          .ram_we   (pointer_phase_q),
          .ram_addr (addr_q),
          .ram_wdata({delay_in_tag, delay_in_data, hold_q}),
          .ram_rdata(ram_rdata)
      );

      // First sample of a pair, taken on every advance and written with the
      // second one on the odd advance
      always_ff @(posedge clk) begin
        if (be_en) begin
          hold_q <= {delay_in_tag, delay_in_data};
        end
      end

      // Fill tracking
      // RAM contents are not reset, so the tags read back are masked until
      // every word of the rotation has been written once.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          filled_q    <= 1'b0;
          read_good_q <= 1'b0;
        end else if (be_en) begin
          filled_q <= filled_q || (pointer_phase_q && pointer_last_q);
          if (!pointer_phase_q) begin
            read_good_q <= filled_q;
          end
        end
      end

      // Unpacking
      assign pick = select_phase_q ? ram_rdata[SAMPLE_W-1:0] : ram_rdata[2*SAMPLE_W-1:SAMPLE_W];

      always_ff @(posedge clk) begin
        if (be_en) begin
          out_data_q <= pick[WIDTH-1:0];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_tag_q <= '0;
        end else if (be_en) begin
          out_tag_q <= read_good_q ? pick[SAMPLE_W-1:WIDTH] : '0;
        end
      end

      assign delay_out_data = out_data_q;
      assign delay_out_tag  = out_tag_q;

    end
  endgenerate

  // Elaboration checks
  if (USE_RAM && (DEPTH < 4 || DEPTH % 2 != 0)) begin : g_bad_depth
    $error("hrs_fft_delay: a RAM delay needs an even DEPTH of at least 4");
  end

endmodule
