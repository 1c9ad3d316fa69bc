// Accumulator storage of the XOR rebuild engine. Both accumulators live in
// four one-port SECDED RAMs, one per column mod 4, so a member column is read
// in the cycle its beat is taken and written back two cycles later while the
// other banks serve the next columns and the rebuild readout. A valid bit per
// column stands in for clearing: a column never written since START reads as
// zero. A rebuild is two passes over one accumulator, a check pass that only
// looks for double-bit errors and a stream pass that sends the columns, with
// K added, through a short output FIFO. A word that goes bad between the two
// passes can no longer stop the stream, so its column leaves with an error
// mark.
`include "cl_assert.svh"

module cl_xor_acc
  import cl_pkg::*, cl_code_pkg::*;
#(
    localparam int unsigned Accs = 2,
    localparam int unsigned AccBits = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Column valid bits, cleared at START
    input logic [Accs-1:0] clear_i,

    // Member columns to accumulate
    input  logic                     beat_valid_i,
    output logic                     beat_ready_o,
    input  logic       [AccBits-1:0] beat_acc_i,
    input  cl_column_t               beat_column_i,
    input  logic       [   CL_Z-1:0] beat_data_i,
    output logic       [   Accs-1:0] rmw_busy_o,
    output logic                     rmw_error_o,
    output logic       [AccBits-1:0] rmw_error_acc_o,

    // Rebuild passes
    input  logic               pass_start_i,
    input  logic [AccBits-1:0] pass_acc_i,
    input  logic               pass_stream_i,
    input  logic               pass_even_i,
    input  logic               pass_cancel_i,
    output logic               pass_busy_o,
    output logic               pass_done_o,
    output logic               pass_error_o,

    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output cl_column_t            out_column_o,
    output logic                  out_last_o,
    output logic                  out_error_o,
    output logic       [CL_Z-1:0] out_data_o,

    // Error injection and read events
    input  logic inject_armed_i,
    input  logic inject_double_i,
    output logic inject_done_o,
    output logic corrected_o,
    output logic uncorrected_o
);

  localparam int unsigned Banks = 4;
  localparam int unsigned BankBits = 2;
  localparam int unsigned Rows = CL_COLUMNS / Banks;
  localparam int unsigned Depth = Accs * Rows;
  localparam int unsigned AddrBits = $clog2(Depth);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam int unsigned PendingBits = 3;
  localparam int unsigned ReadLatency = 2;
  localparam cl_column_t LastColumn = cl_column_t'(CL_COLUMNS - 1);

  typedef logic [AddrBits-1:0] addr_t;
  typedef logic [BankBits-1:0] bank_t;

  typedef struct packed {
    logic [AccBits-1:0] acc;
    cl_column_t         column;
    logic               written;
    logic [CL_Z-1:0]    data;
  } rmw_stage_t;

  typedef struct packed {
    logic       valid;
    cl_column_t column;
    logic       written;
  } pass_stage_t;

  typedef struct packed {
    cl_column_t      column;
    logic            last;
    logic            error;
    logic [CL_Z-1:0] data;
  } out_beat_t;

  typedef logic [CL_COLUMN_BITS-BankBits-1:0] row_t;

  function automatic addr_t address(logic [AccBits-1:0] acc, row_t row);
    return acc ? addr_t'(Rows) + addr_t'(row) : addr_t'(row);
  endfunction

  // Column valid bits
  logic        [        Accs-1:0][CL_COLUMNS-1:0] written_q;

  // Bank ports
  logic        [       Banks-1:0]                 bank_req;
  logic        [       Banks-1:0]                 bank_we;
  addr_t       [       Banks-1:0]                 bank_addr;
  logic        [       Banks-1:0][      CL_Z-1:0] bank_rdata;
  logic        [       Banks-1:0][           1:0] bank_inject;
  logic        [       Banks-1:0]                 bank_corrected;
  logic        [       Banks-1:0]                 bank_uncorrected;
  logic        [       Banks-1:0]                 write_now;
  logic        [       Banks-1:0]                 write_last_q;
  logic        [       Banks-1:0]                 bank_free;
  logic        [        CL_Z-1:0]                 write_data;

  // Error injection
  logic                                           inject;
  logic                                           inject_done_q;

  // Read-modify-write pipeline
  logic                                           rmw1_valid_q;
  logic                                           rmw2_valid_q;
  rmw_stage_t                                     rmw1_q;
  rmw_stage_t                                     rmw2_q;
  logic                                           beat_take;
  logic        [        CL_Z-1:0]                 rmw_old;

  // Pass pipeline
  logic                                           pass_active_q;
  logic        [     AccBits-1:0]                 pass_acc_q;
  logic                                           pass_stream_q;
  logic                                           pass_even_q;
  logic                                           pass_error_q;
  cl_column_t                                     pass_column_q;
  pass_stage_t                                    pass1_q;
  pass_stage_t                                    pass2_q;
  logic        [        CL_Z-1:0]                 pass_k_q;
  logic                                           pass_issue;
  bank_t                                          pass_bank;
  logic                                           pass_room;
  logic        [        CL_Z-1:0]                 pass_old;
  logic                                           pass2_uncorrected;
  logic                                           pass2_error;

  // Output queue
  logic                                           out_push;
  out_beat_t                                      out_push_data;
  out_beat_t                                      out_head;
  logic        [OutCountBits-1:0]                 out_count;
  logic                                           unused_out_push_ready;
  logic                                           out_take;

  // Bank arbitration. The delayed write owns its bank in the cycle after a
  // write request, so no read goes there in the write cycle or the next one.
  // A bank with a member read in stage 1 is held too, which keeps a column
  // from being read again before its write.
  for (genvar k = 0; k < Banks; k++) begin : g_free
    assign write_now[k] = rmw2_valid_q && (rmw2_q.column[BankBits-1:0] == bank_t'(k));
    assign bank_free[k] = !write_now[k] && !write_last_q[k]
        && !(rmw1_valid_q && (rmw1_q.column[BankBits-1:0] == bank_t'(k)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_last_q <= '0;
    end else begin
      write_last_q <= write_now;
    end
  end

  assign beat_ready_o = bank_free[beat_column_i[BankBits-1:0]];
  assign beat_take = beat_valid_i && beat_ready_o;

  // Read-modify-write: read at the beat, XOR and write back two cycles later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw1_valid_q <= 1'b0;
      rmw2_valid_q <= 1'b0;
    end else begin
      rmw1_valid_q <= beat_take;
      rmw2_valid_q <= rmw1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      rmw1_q <= '{
          acc: beat_acc_i,
          column: beat_column_i,
          written: written_q[beat_acc_i][beat_column_i],
          data: beat_data_i
      };
    end
    if (rmw1_valid_q) rmw2_q <= rmw1_q;
  end

  assign rmw_old = rmw2_q.written ? bank_rdata[rmw2_q.column[BankBits-1:0]] : '0;
  assign write_data = rmw_old ^ rmw2_q.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int unsigned a = 0; a < Accs; a++) begin
        if (clear_i[a]) begin
          written_q[a] <= '0;
        end else if (rmw2_valid_q && (rmw2_q.acc == AccBits'(a))) begin
          written_q[a][rmw2_q.column] <= 1'b1;
        end
      end
    end
  end

  assign rmw_error_o = rmw2_valid_q && rmw2_q.written
      && bank_uncorrected[rmw2_q.column[BankBits-1:0]];
  assign rmw_error_acc_o = rmw2_q.acc;

  for (genvar a = 0; a < Accs; a++) begin : g_busy
    assign rmw_busy_o[a] = (rmw1_valid_q && (rmw1_q.acc == AccBits'(a)))
        || (rmw2_valid_q && (rmw2_q.acc == AccBits'(a)));
  end

  // Pass issue, one column per cycle when the bank is free and, for the
  // stream pass, the output queue has room for everything in flight
  assign pass_bank = pass_column_q[BankBits-1:0];
  assign pass_room = (int'(out_count) + int'(pass1_q.valid) + int'(pass2_q.valid)) < OutDepth;
  assign pass_issue = pass_active_q && !pass_cancel_i && (pass_column_q != cl_column_t'(CL_COLUMNS))
      && bank_free[pass_bank] && !(beat_take && (beat_column_i[BankBits-1:0] == pass_bank))
      && (!pass_stream_q || pass_room);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q <= 1'b0;
      pass_acc_q <= '0;
      pass_stream_q <= 1'b0;
      pass_even_q <= 1'b0;
      pass_column_q <= '0;
      pass_error_q <= 1'b0;
      pass1_q <= '0;
      pass2_q <= '0;
    end else begin
      if (pass_start_i) begin
        pass_active_q <= 1'b1;
        pass_acc_q <= pass_acc_i;
        pass_stream_q <= pass_stream_i;
        pass_even_q <= pass_even_i;
        pass_column_q <= '0;
        pass_error_q <= 1'b0;
      end else if (pass_done_o || (pass_cancel_i && !pass1_q.valid && !pass2_q.valid)) begin
        pass_active_q <= 1'b0;
      end else if (pass_issue) begin
        pass_column_q <= pass_column_q + 1'b1;
      end
      if (pass2_error) pass_error_q <= 1'b1;

      pass1_q.valid <= pass_issue;
      pass1_q.column <= pass_column_q;
      pass1_q.written <= written_q[pass_acc_q][pass_column_q];
      pass2_q <= pass1_q;
    end
  end

  // K for the column in stage 2, registered to keep the constant table off
  // the RAM output path
  always_ff @(posedge clk_i) begin
    if (pass1_q.valid) pass_k_q <= pass_even_q ? CL_XOR_K[pass1_q.column] : '0;
  end

  assign pass_old = pass2_q.written ? bank_rdata[pass2_q.column[BankBits-1:0]] : '0;
  assign pass2_uncorrected = pass2_q.valid && pass2_q.written
      && bank_uncorrected[pass2_q.column[BankBits-1:0]];
  assign pass2_error = pass2_uncorrected && !pass_stream_q;

  // A check pass ends with the data of its last column, a stream pass when
  // its last column leaves the queue
  assign pass_done_o = pass_active_q && !pass_cancel_i
      && (pass_stream_q ? (out_take && out_head.last)
                        : (pass2_q.valid && (pass2_q.column == LastColumn)));
  assign pass_error_o = pass_error_q || pass2_error;
  assign pass_busy_o = pass_active_q || pass1_q.valid || pass2_q.valid;

  // Output queue
  assign out_push = pass2_q.valid && pass_stream_q;
  assign out_push_data = '{
          column: pass2_q.column,
          last: (pass2_q.column == LastColumn),
          error: pass2_uncorrected,
          data: pass_old ^ pass_k_q
      };

  cl_fifo #(
      .T    (out_beat_t),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(out_push),
      .push_ready_o(unused_out_push_ready),
      .push_data_i (out_push_data),
      .pop_valid_o (out_valid_o),
      .pop_ready_i (out_ready_i),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  assign out_take = out_valid_o && out_ready_i;
  assign out_column_o = out_head.column;
  assign out_last_o = out_head.last;
  assign out_error_o = out_head.error;
  assign out_data_o = out_head.data;

  // Bank ports: the write of stage 2, else the member read, else the pass read
  for (genvar k = 0; k < Banks; k++) begin : g_bank
    logic member_read;
    logic pass_read;

    assign member_read = beat_take && (beat_column_i[BankBits-1:0] == bank_t'(k));
    assign pass_read = pass_issue && (pass_bank == bank_t'(k));
    assign bank_req[k] = write_now[k] || member_read || pass_read;
    assign bank_we[k] = write_now[k];
    assign bank_inject[k] = (write_now[k] && inject) ? {inject_double_i, 1'b1} : 2'b00;

    always_comb begin
      if (write_now[k]) begin
        bank_addr[k] = address(rmw2_q.acc, rmw2_q.column[CL_COLUMN_BITS-1:BankBits]);
      end else if (member_read) begin
        bank_addr[k] = address(beat_acc_i, beat_column_i[CL_COLUMN_BITS-1:BankBits]);
      end else begin
        bank_addr[k] = address(pass_acc_q, pass_column_q[CL_COLUMN_BITS-1:BankBits]);
      end
    end

    cl_ram_ecc_1p #(
        .DEPTH(Depth),
        .WIDTH(CL_Z)
    ) u_ram (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (bank_req[k]),
        .we_i         (bank_we[k]),
        .addr_i       (bank_addr[k]),
        .wdata_i      (write_data),
        .rdata_o      (bank_rdata[k]),
        .inject_i     (bank_inject[k]),
        .corrected_o  (bank_corrected[k]),
        .uncorrected_o(bank_uncorrected[k])
    );
  end

  // Injection takes the next accumulator write and reports from a register
  // one cycle later. cl_regs disarms only at the end of the report cycle, so
  // we keep the write in that cycle from taking the same request again.
  assign inject = rmw2_valid_q && inject_armed_i && !inject_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_done_q <= 1'b0;
    end else begin
      inject_done_q <= inject;
    end
  end

  assign inject_done_o = inject_done_q;

  // Read events of written columns. Both passes read every column of the
  // rebuild, so each bank counts a faulty word once until it is written
  // again. Two reads can report in one cycle, so the events queue and leave
  // one per cycle.
  logic [Banks-1:0] read_checked;
  logic [Banks-1:0] counted_corrected;
  logic [Banks-1:0] counted_uncorrected;

  for (genvar k = 0; k < Banks; k++) begin : g_seen
    assign read_checked[k] =
        (rmw2_valid_q && rmw2_q.written && (rmw2_q.column[BankBits-1:0] == bank_t'(k)))
        || (pass2_q.valid && pass2_q.written && (pass2_q.column[BankBits-1:0] == bank_t'(k)));

    cl_ecc_seen #(
        .WORDS       (Depth),
        .READ_LATENCY(ReadLatency)
    ) u_seen (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_i      (bank_we[k]),
        .write_addr_i (bank_addr[k]),
        .read_addr_i  (bank_addr[k]),
        .corrected_i  (read_checked[k] && bank_corrected[k]),
        .uncorrected_i(read_checked[k] && bank_uncorrected[k]),
        .corrected_o  (counted_corrected[k]),
        .uncorrected_o(counted_uncorrected[k])
    );
  end

  logic [1:0] corrected_now;
  logic [1:0] uncorrected_now;
  logic [PendingBits-1:0] corrected_pending_q;
  logic [PendingBits-1:0] uncorrected_pending_q;

  assign corrected_now = 2'(rmw2_valid_q && counted_corrected[rmw2_q.column[BankBits-1:0]])
      + 2'(pass2_q.valid && counted_corrected[pass2_q.column[BankBits-1:0]]);
  assign uncorrected_now = 2'(rmw2_valid_q && counted_uncorrected[rmw2_q.column[BankBits-1:0]])
      + 2'(pass2_q.valid && counted_uncorrected[pass2_q.column[BankBits-1:0]]);

  function automatic logic [PendingBits-1:0] pending_next(logic [PendingBits-1:0] pending,
                                                          logic [1:0] now);
    logic [PendingBits:0] sum;
    sum = (PendingBits + 1)'(pending) + (PendingBits + 1)'(now) - (PendingBits + 1)'(pending != '0);
    return sum[PendingBits] ? '1 : sum[PendingBits-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_pending_q   <= '0;
      uncorrected_pending_q <= '0;
    end else begin
      corrected_pending_q   <= pending_next(corrected_pending_q, corrected_now);
      uncorrected_pending_q <= pending_next(uncorrected_pending_q, uncorrected_now);
    end
  end

  assign corrected_o   = (corrected_pending_q != '0);
  assign uncorrected_o = (uncorrected_pending_q != '0);

  `CL_ASSERT_INIT(cl_xor_acc_banks_divide_columns, (CL_COLUMNS % Banks) == 0)
  `CL_ASSERT_KNOWN(cl_xor_acc_controls_known, {beat_valid_i, pass_start_i, pass_cancel_i, clear_i})
  `CL_ASSERT(cl_xor_acc_column_range, beat_valid_i |-> (beat_column_i <= LastColumn))
  `CL_ASSERT(cl_xor_acc_pass_start_idle, pass_start_i |-> !pass_busy_o)
  `CL_ASSERT(cl_xor_acc_out_room, out_push |-> unused_out_push_ready)
  `CL_ASSERT(cl_xor_acc_one_write, $onehot0(write_now))
  `CL_ASSERT(cl_xor_acc_no_read_after_write,
             (bank_req & ~bank_we & (write_last_q | write_now)) == '0)
  `CL_ASSERT(cl_xor_acc_clear_quiet, (clear_i & rmw_busy_o) == '0)
  `CL_ASSERT(cl_xor_acc_inject_report, inject_done_o == $past(inject))

`ifndef CL_NO_ASSERT
  // A request that took its write stays spent until cl_regs shows armed low,
  // which it does after the disarm and for a cycle after every new request
  logic inject_spent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_spent_q <= 1'b0;
    end else if (inject) begin
      inject_spent_q <= 1'b1;
    end else if (!inject_armed_i) begin
      inject_spent_q <= 1'b0;
    end
  end

  `CL_ASSERT(cl_xor_acc_inject_once, inject |-> !inject_spent_q)
`endif

endmodule
