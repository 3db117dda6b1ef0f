// ----------------------------------------------------------------------------
// hrs_est_tables.sv : basis and matrix tables with the host port
// ----------------------------------------------------------------------------

module hrs_est_tables #(
    parameter int LOG2_NMAX = 11
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Host port, from the register file
    input  logic                              regs_basis_en,
    input  logic                              regs_basis_we,
    input  logic                              regs_basis_matrix,
    input  logic                              regs_basis_bank,
    input  logic        [LOG2_NMAX+2:0]       regs_basis_addr,
    input  logic        [         17:0]       regs_basis_wdata,
    output logic        [         17:0]       est_regs_basis_rdata,
    output logic        [          1:0]       tables_bank_written,
    // Basis read, one sample a cycle
    input  logic                              proj_basis_rd_en,
    input  logic                              proj_basis_rd_bank,
    input  logic        [LOG2_NMAX-1:0]       proj_basis_rd_addr,
    output logic signed [          7:0][17:0] tables_proj_basis,
    // Matrix read
    input  logic                              coef_matrix_rd_en,
    input  logic                              coef_matrix_rd_bank,
    input  logic        [          6:0]       coef_matrix_rd_addr,
    output logic        [         17:0]       tables_coef_matrix
);

  localparam int N_BANKS = 2;
  localparam int N_ROWS = 8;
  localparam int VALUE_W = 18;
  localparam int WORD_W = N_ROWS * VALUE_W;
  localparam int DEPTH = 2 ** LOG2_NMAX;
  localparam int MATRIX_DEPTH = 72;
  localparam logic [2:0] LAST_ROW = 3'd7;

  // ==========================================================================
  // Host address split
  // ==========================================================================

  logic [          2:0] host_row;
  logic [LOG2_NMAX-1:0] host_index;
  logic                 host_basis;
  logic                 host_matrix;
  logic                 host_basis_read;
  logic                 host_basis_commit;

  assign host_row          = regs_basis_addr[2:0];
  assign host_index        = regs_basis_addr[LOG2_NMAX+2:3];
  assign host_basis        = regs_basis_en && !regs_basis_matrix;
  assign host_matrix       = regs_basis_en && regs_basis_matrix;
  assign host_basis_read   = host_basis && !regs_basis_we;
  assign host_basis_commit = host_basis && regs_basis_we && host_row == LAST_ROW;

  // Staged rows
  // A sample's eight values share one RAM word with no write mask, so rows 0
  // to 6 wait here and the write of row 7 stores the whole word.
  logic [N_ROWS-2:0][VALUE_W-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (host_basis && regs_basis_we && host_row != LAST_ROW) begin
      stage_q[host_row] <= regs_basis_wdata;
    end
  end

  // ==========================================================================
  // Banks written since reset
  // ==========================================================================

  // The register file raises the enable only for a write it carried out, so
  // a refused write leaves the flag clear.
  logic [N_BANKS-1:0] written_q;

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_written
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_q[bank] <= 1'b0;
      end else if (regs_basis_en && regs_basis_we && regs_basis_bank == bank[0]) begin
        written_q[bank] <= 1'b1;
      end
    end
  end

  assign tables_bank_written = written_q;

  // ==========================================================================
  // Basis RAMs, one per bank
  // ==========================================================================

  logic [N_BANKS-1:0][WORD_W-1:0] basis_rdata;
  logic [N_BANKS-1:0]             proj_read_q;

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_basis
    logic                 proj_read;
    logic                 host_access;
    logic                 ram_en;
    logic                 ram_we;
    logic [LOG2_NMAX-1:0] ram_addr;

    // The estimator reads a bank only while it is busy, when the register
    // file refuses host accesses to it, so the estimator simply wins.
    assign proj_read   = proj_basis_rd_en && proj_basis_rd_bank == bank[0];
    assign host_access = regs_basis_bank == bank[0] && (host_basis_read || host_basis_commit);
    assign ram_en      = proj_read || host_access;
    assign ram_we      = !proj_read && host_basis_commit;
    assign ram_addr    = proj_read ? proj_basis_rd_addr : host_index;

    hrs_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_basis_ram (
        .clk      (clk),
        .ram_en   (ram_en),
        .ram_we   (ram_we),
        .ram_addr (ram_addr),
        .ram_wdata({regs_basis_wdata, stage_q}),
        .ram_rdata(basis_rdata[bank])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        proj_read_q[bank] <= 1'b0;
      end else begin
        proj_read_q[bank] <= proj_read;
      end
    end
  end

  // ==========================================================================
  // Matrix RAMs, one per bank
  // ==========================================================================

  logic [N_BANKS-1:0][VALUE_W-1:0] matrix_rdata;

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_matrix
    logic       coef_read;
    logic       host_read;
    logic       host_write;
    logic [6:0] rd_addr;

    assign coef_read  = coef_matrix_rd_en && coef_matrix_rd_bank == bank[0];
    assign host_read  = host_matrix && !regs_basis_we && regs_basis_bank == bank[0];
    assign host_write = host_matrix && regs_basis_we && regs_basis_bank == bank[0];
    assign rd_addr    = coef_read ? coef_matrix_rd_addr : regs_basis_addr[6:0];

    hrs_ram_1r1w #(
        .DEPTH(MATRIX_DEPTH),
        .WIDTH(VALUE_W)
    ) u_matrix_ram (
        .clk        (clk),
        .ram_wr_en  (host_write),
        .ram_wr_addr(regs_basis_addr[6:0]),
        .ram_wr_data(regs_basis_wdata),
        .ram_rd_en  (coef_read || host_read),
        .ram_rd_addr(rd_addr),
        .ram_rd_data(matrix_rdata[bank])
    );
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic       coef_bank_q;
  logic       host_bank_q;
  logic       host_matrix_q;
  logic [2:0] host_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_bank_q <= 1'b0;
    end else if (coef_matrix_rd_en) begin
      coef_bank_q <= coef_matrix_rd_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_bank_q   <= 1'b0;
      host_matrix_q <= 1'b0;
      host_row_q    <= '0;
    end else if (regs_basis_en && !regs_basis_we) begin
      host_bank_q   <= regs_basis_bank;
      host_matrix_q <= regs_basis_matrix;
      host_row_q    <= host_row;
    end
  end

  logic [WORD_W-1:0] host_word;

  // Projection word, zero after a cycle without a projection read. A chirp
  // without a basis reads nothing, so no RAM value reaches its products.
  always_comb begin
    tables_proj_basis = '0;
    for (int bank = 0; bank < N_BANKS; bank++) begin
      if (proj_read_q[bank]) begin
        tables_proj_basis = tables_proj_basis | basis_rdata[bank];
      end
    end
  end

  assign tables_coef_matrix = matrix_rdata[coef_bank_q];
  assign host_word = basis_rdata[host_bank_q];
  assign est_regs_basis_rdata = host_matrix_q ? matrix_rdata[host_bank_q]
                                              : host_word[host_row_q*VALUE_W+:VALUE_W];

endmodule
