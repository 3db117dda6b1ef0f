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
    // Basis read, one sample a cycle
    input  logic                              proj_basis_rd_en,
    input  logic                              proj_basis_rd_bank,
    // The same read one cycle ahead
    input  logic                              proj_basis_early_en,
    input  logic                              proj_basis_early_bank,
    input  logic        [LOG2_NMAX-1:0]       proj_basis_early_addr,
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
  // Host write stage
  // ==========================================================================

  // A host write reaches the tables one cycle after the register file
  // carries it out. Its enable comes from the APB address decode late in the
  // cycle, so only write_q sees it, and the other stage flops take the port
  // every cycle.
  logic                 write_q;
  logic                 write_matrix_q;
  logic                 write_bank_q;
  logic [LOG2_NMAX+2:0] write_addr_q;
  logic [  VALUE_W-1:0] write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q        <= 1'b0;
      write_matrix_q <= 1'b0;
      write_bank_q   <= 1'b0;
      write_addr_q   <= '0;
      write_data_q   <= '0;
    end else begin
      write_q        <= regs_basis_en && regs_basis_we;
      write_matrix_q <= regs_basis_matrix;
      write_bank_q   <= regs_basis_bank;
      write_addr_q   <= regs_basis_addr;
      write_data_q   <= regs_basis_wdata;
    end
  end

  logic [          2:0] write_row;
  logic [LOG2_NMAX-1:0] write_index;
  logic                 write_basis;
  logic                 write_commit;

  assign write_row    = write_addr_q[2:0];
  assign write_index  = write_addr_q[LOG2_NMAX+2:3];
  assign write_basis  = write_q && !write_matrix_q;
  assign write_commit = write_basis && write_row == LAST_ROW;

  // Staged rows
  // A sample's eight values share one RAM word with no write mask, so rows 0
  // to 6 wait here and the write of row 7 stores the whole word.
  logic [N_ROWS-2:0][VALUE_W-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (write_basis && write_row != LAST_ROW) begin
      stage_q[write_row] <= write_data_q;
    end
  end

  // ==========================================================================
  // Banks written since reset
  // ==========================================================================

  // The mark only zeroes host reads of a bank that has had no write since
  // reset, because the RAMs are not reset. Whether a chirp is fitted comes
  // from the register file's LOADED bits instead. The register file raises
  // the enable only for a write it carried out, so a refused write leaves
  // the mark clear.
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

  // ==========================================================================
  // Host read
  // ==========================================================================

  logic [          2:0] host_row;
  logic [LOG2_NMAX-1:0] host_index;
  logic                 host_read;
  logic                 host_basis_read;
  logic                 host_matrix_read;

  assign host_row         = regs_basis_addr[2:0];
  assign host_index       = regs_basis_addr[LOG2_NMAX+2:3];
  assign host_read        = regs_basis_en && !regs_basis_we;
  assign host_basis_read  = host_read && !regs_basis_matrix;
  assign host_matrix_read = host_read && regs_basis_matrix;

  // ==========================================================================
  // Basis RAMs, one per bank
  // ==========================================================================

  logic [N_BANKS-1:0][WORD_W-1:0] basis_rdata;
  logic [N_BANKS-1:0]             proj_read_q;

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_basis
    logic                 proj_read;
    logic                 host_bank_read;
    logic                 early_proj_read;
    logic                 early_commit;
    logic                 ctl_en_q;
    logic                 ctl_we_q;
    logic [LOG2_NMAX-1:0] ctl_addr_q;
    logic                 ram_en;
    logic                 ram_we;
    logic [LOG2_NMAX-1:0] ram_addr;

    // The estimator reads a bank only while it is busy, when the register
    // file refuses host accesses to it, so the estimator simply wins. A host
    // read that meets a commit of its own sample takes the value from the
    // write stage instead of the RAM.
    assign proj_read      = proj_basis_rd_en && proj_basis_rd_bank == bank[0];
    assign host_bank_read = host_basis_read && regs_basis_bank == bank[0];

    // The projection read and the commit of a staged sample are both known
    // one cycle ahead: the read from the extractor's next values, the commit
    // from the host write that the stage takes. Their enable, write enable
    // and address are registered here, so that they reach the RAM pins from
    // flops, and only the host read, whose address is a register of the
    // register file, is added after them. In each cycle ctl_en_q is the
    // projection read or the commit of this bank, ctl_we_q the commit without
    // a projection read, and ctl_addr_q the address of the one that wins.
    assign early_proj_read = proj_basis_early_en && proj_basis_early_bank == bank[0];
    assign early_commit    = regs_basis_en && regs_basis_we && !regs_basis_matrix
                          && regs_basis_addr[2:0] == LAST_ROW && regs_basis_bank == bank[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctl_en_q   <= 1'b0;
        ctl_we_q   <= 1'b0;
        ctl_addr_q <= '0;
      end else begin
        ctl_en_q   <= early_proj_read || early_commit;
        ctl_we_q   <= early_commit && !early_proj_read;
        ctl_addr_q <= early_proj_read ? proj_basis_early_addr : regs_basis_addr[LOG2_NMAX+2:3];
      end
    end

    assign ram_en   = ctl_en_q || host_bank_read;
    assign ram_we   = ctl_we_q;
    assign ram_addr = ctl_en_q ? ctl_addr_q : host_index;

    hrs_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_basis_ram (
        .clk      (clk),
        .ram_en   (ram_en),
        .ram_we   (ram_we),
        .ram_addr (ram_addr),
        .ram_wdata({write_data_q, stage_q}),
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
    logic       host_bank_read;
    logic       matrix_write;
    logic [6:0] rd_addr;

    assign coef_read      = coef_matrix_rd_en && coef_matrix_rd_bank == bank[0];
    assign host_bank_read = host_matrix_read && regs_basis_bank == bank[0];
    assign matrix_write   = write_q && write_matrix_q && write_bank_q == bank[0];
    assign rd_addr        = coef_read ? coef_matrix_rd_addr : regs_basis_addr[6:0];

    hrs_ram_1r1w #(
        .DEPTH(MATRIX_DEPTH),
        .WIDTH(VALUE_W)
    ) u_matrix_ram (
        .clk        (clk),
        .ram_wr_en  (matrix_write),
        .ram_wr_addr(write_addr_q[6:0]),
        .ram_wr_data(write_data_q),
        .ram_rd_en  (coef_read || host_bank_read),
        .ram_rd_addr(rd_addr),
        .ram_rd_data(matrix_rdata[bank])
    );
  end

  // ==========================================================================
  // Host read forwarding
  // ==========================================================================

  // A read in the cycle after a write of the same word would find the RAM
  // not yet written, so it takes the value from the write stage. A read of a
  // bank never written since reset returns zero.
  logic               same_bank;
  logic               forward_matrix;
  logic               forward_basis;
  logic               host_direct;
  logic [VALUE_W-1:0] host_value;

  assign same_bank      = write_q && write_bank_q == regs_basis_bank
                       && write_matrix_q == regs_basis_matrix;
  assign forward_matrix = same_bank && write_matrix_q && write_addr_q[6:0] == regs_basis_addr[6:0];
  assign forward_basis = same_bank && write_commit && write_index == host_index;

  always_comb begin
    host_direct = written_q[regs_basis_bank] && !forward_matrix && !forward_basis;
    host_value  = '0;
    if (!written_q[regs_basis_bank]) begin
      host_value = '0;
    end else if (forward_matrix || host_row == LAST_ROW) begin
      host_value = write_data_q;
    end else begin
      host_value = stage_q[host_row];
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic               coef_bank_q;
  logic               host_bank_q;
  logic               host_matrix_q;
  logic [        2:0] host_row_q;
  logic               host_direct_q;
  logic [VALUE_W-1:0] host_value_q;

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
      host_direct_q <= 1'b0;
      host_value_q  <= '0;
    end else if (host_read) begin
      host_bank_q   <= regs_basis_bank;
      host_matrix_q <= regs_basis_matrix;
      host_row_q    <= host_row;
      host_direct_q <= host_direct;
      host_value_q  <= host_value;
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

  always_comb begin
    if (!host_direct_q) begin
      est_regs_basis_rdata = host_value_q;
    end else if (host_matrix_q) begin
      est_regs_basis_rdata = matrix_rdata[host_bank_q];
    end else begin
      est_regs_basis_rdata = host_word[host_row_q*VALUE_W+:VALUE_W];
    end
  end

endmodule
