// Ping-pong LLR banks of one engine
//
// Each bank is a one-port RAM of one column per word behind a SECDED
// wrapper. The loader writes one bank while the engine reads the other, so a
// bank sees either a write or a read in a cycle. Read data is checked and
// corrected after the RAM and reaches the engine CL_LLR_READ_LATENCY cycles
// after the read, with the double-bit flag beside it. An armed injection
// for this engine's LLR banks takes the next load write. Initialization, the
// check sweep and the output pass each read every word, so an error is
// counted only at the first read that finds it after the word was written.
`include "cl_assert.svh"

module cl_dmem_bank
  import cl_code_pkg::*;
  import cl_pkg::*;
#(
    parameter logic ENGINE = 1'b0
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              wr_valid_i,
    input  logic                              wr_bank_i,
    input  cl_column_t                        wr_column_i,
    input  logic       [CL_Z*CL_LLR_BITS-1:0] wr_llr_i,
    input  logic                              rd_en_i,
    input  logic                              rd_bank_i,
    input  cl_column_t                        rd_column_i,
    output logic       [CL_Z*CL_LLR_BITS-1:0] rd_data_o,
    output logic                              rd_uncorrected_o,
    input  cl_inject_t                        inject_i,
    output logic                              inject_done_o,
    output logic                              corrected_o,
    output logic                              uncorrected_o
);

  localparam int unsigned Banks = CL_BANKS_PER_ENGINE;
  localparam int unsigned BankWidth = CL_Z * CL_LLR_BITS;
  localparam int unsigned ColumnAddrBits = $clog2(CL_COLUMNS);

  logic [Banks-1:0]                     bank_write;
  logic [Banks-1:0]                     bank_read;
  logic [Banks-1:0]                     bank_req;
  logic [Banks-1:0][ColumnAddrBits-1:0] bank_addr;
  logic [Banks-1:0][     BankWidth-1:0] bank_rdata;
  logic [Banks-1:0]                     bank_corrected;
  logic [Banks-1:0]                     bank_uncorrected;
  logic                                 read_q;
  logic                                 read_bank_q;
  logic                                 read_bank_2q;
  logic                                 inject_take;

  // The next load write takes an LLR injection, whatever the iteration
  wire                                  unused_inject;
  assign unused_inject = ^{inject_i.at_iter, inject_i.iter};

  assign inject_take = inject_i.armed && (inject_i.mem == CL_MEM_LLR) &&
                       (inject_i.engine == ENGINE) && wr_valid_i;
  assign inject_done_o = inject_take;

  // Banks
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign bank_write[b] = wr_valid_i && (wr_bank_i == b[0]);
    assign bank_read[b] = rd_en_i && (rd_bank_i == b[0]);
    assign bank_req[b] = bank_write[b] || bank_read[b];
    assign bank_addr[b] = bank_write[b] ? ColumnAddrBits'(wr_column_i)
                                        : ColumnAddrBits'(rd_column_i);

    cl_ram_ecc_1p #(
        .DEPTH(CL_COLUMNS),
        .WIDTH(BankWidth)
    ) u_ram (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (bank_req[b]),
        .we_i         (bank_write[b]),
        .addr_i       (bank_addr[b]),
        .wdata_i      (wr_llr_i),
        .rdata_o      (bank_rdata[b]),
        .inject_i     ((inject_take && bank_write[b]) ? {inject_i.double_bit, 1'b1} : 2'b00),
        .corrected_o  (bank_corrected[b]),
        .uncorrected_o(bank_uncorrected[b])
    );
  end

  // Read bank select, two cycles after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_bank_q <= 1'b0;
      read_bank_2q <= 1'b0;
    end else begin
      read_q <= rd_en_i;
      if (rd_en_i) read_bank_q <= rd_bank_i;
      if (read_q) read_bank_2q <= read_bank_q;
    end
  end

  assign rd_data_o = bank_rdata[read_bank_2q];
  assign rd_uncorrected_o = |bank_uncorrected;

  // Words already counted. The seen bits are addressed by {column, bank},
  // which keeps the words of both banks in one dense range.
  localparam int unsigned SeenWords = Banks * CL_COLUMNS;

  cl_ecc_seen #(
      .WORDS       (SeenWords),
      .READ_LATENCY(CL_LLR_READ_LATENCY)
  ) u_seen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (wr_valid_i),
      .write_addr_i ({ColumnAddrBits'(wr_column_i), wr_bank_i}),
      .read_addr_i  ({ColumnAddrBits'(rd_column_i), rd_bank_i}),
      .corrected_i  (|bank_corrected),
      .uncorrected_i(|bank_uncorrected),
      .corrected_o  (corrected_o),
      .uncorrected_o(uncorrected_o)
  );

  `CL_ASSERT_INIT(cl_dmem_bank_two_banks, Banks == 2)
  `CL_ASSERT_INIT(cl_dmem_bank_latency, CL_LLR_READ_LATENCY == 2)
  `CL_ASSERT(cl_dmem_bank_no_collision, !(wr_valid_i && rd_en_i && (wr_bank_i == rd_bank_i)))
  `CL_ASSERT(cl_dmem_bank_write_column, wr_valid_i |-> (wr_column_i < cl_column_t'(CL_COLUMNS)))
  `CL_ASSERT(cl_dmem_bank_read_column, rd_en_i |-> (rd_column_i < cl_column_t'(CL_COLUMNS)))
  `CL_ASSERT(cl_dmem_bank_one_flag, $onehot0(bank_corrected | bank_uncorrected))

endmodule
