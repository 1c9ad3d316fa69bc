// Independent checks and data out for decoded codewords. cl_post takes one
// whole codeword at a time from either engine or from the XOR rebuild, picked
// round robin whenever an output buffer is free, and runs the syndrome, CRC,
// shortened-bit and corrected-bit checks on the fly while all 72 columns go
// into one of two output buffers. A decode that its engine stopped on a
// double-bit error skips the checks and is answered MEMORY, and so is a
// rebuild with a column that cl_xor read uncorrectable. An abort marks
// every codeword of the job for dropping, including one that arrives after
// our acknowledge, until cl_dmem and cl_xor have acknowledged it too.
`include "cl_assert.svh"

module cl_post
  import cl_pkg::*, cl_code_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  cl_cfg_t                          cfg_i,
    // Decoded codewords from the engines
    input  logic            [CL_ENGINES-1:0] in_valid_i,
    output logic            [CL_ENGINES-1:0] in_ready_o,
    input  cl_dec_head_t    [CL_ENGINES-1:0] in_head_i,
    input  cl_dec_beat_t    [CL_ENGINES-1:0] in_beat_i,
    // Rebuilt codewords from cl_xor
    input  logic                             rebuild_valid_i,
    output logic                             rebuild_ready_o,
    input  cl_dec_head_t                     rebuild_head_i,
    input  cl_dec_beat_t                     rebuild_beat_i,
    input  logic                             rebuild_error_i,
    // Bank release to cl_dmem
    output logic                             bank_release_valid_o,
    output cl_bank_t                         bank_release_o,
    // Result to cl_sched
    output logic                             post_result_valid_o,
    input  logic                             post_result_ready_i,
    output cl_post_result_t                  post_result_o,
    // Stripe members to cl_xor
    output logic                             xor_beat_valid_o,
    input  logic                             xor_beat_ready_i,
    output cl_xor_beat_t                     xor_beat_o,
    // Data out through the write client
    output logic                             wr_req_valid_o,
    input  logic                             wr_req_ready_i,
    output cl_axi_req_t                      wr_req_o,
    output logic                             wr_data_valid_o,
    input  logic                             wr_data_ready_i,
    output cl_beat_t                         wr_data_o,
    input  logic                             wr_resp_valid_i,
    output logic                             wr_resp_ready_o,
    input  logic                             wr_resp_error_i,
    // Abort
    input  cl_abort_t                        abort_i,
    output logic                             abort_ack_o,
    input  logic                             dmem_abort_ack_i,
    input  logic                             xor_abort_ack_i,
    // Error injection and memory events
    input  cl_inject_t                       inject_i,
    output logic                             inject_done_o,
    output cl_mem_events_t                   mem_corrected_o,
    output cl_mem_events_t                   mem_uncorrected_o,
    // Events
    output logic                             miscorrection_o,
    output logic                             log_valid_o,
    input  logic                             log_ready_i,
    output cl_log_t                          log_o
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned BufferBits = $clog2(Buffers);
  localparam int unsigned Sources = CL_ENGINES + 1;
  localparam int unsigned SourceBits = $clog2(Sources);
  localparam int unsigned Rebuild = CL_ENGINES;
  localparam int unsigned CountBits = 16;

  // Sources: the engines, then the rebuild
  logic         [Sources-1:0] source_valid;
  logic         [Sources-1:0] source_ready;
  cl_dec_head_t [Sources-1:0] source_head;
  cl_dec_beat_t [Sources-1:0] source_beat;

  assign source_valid = {rebuild_valid_i, in_valid_i};
  assign source_head = {rebuild_head_i, in_head_i};
  assign source_beat = {rebuild_beat_i, in_beat_i};
  assign in_ready_o = source_ready[CL_ENGINES-1:0];
  assign rebuild_ready_o = source_ready[Rebuild];

  // Source pick, round robin, whenever the next buffer is free
  logic                  active_q;
  logic [SourceBits-1:0] grant_q;
  logic [   Sources-1:0] pick_request;
  logic [   Sources-1:0] pick;
  logic [SourceBits-1:0] pick_index;
  logic                  grant;
  logic [BufferBits-1:0] write_buffer_q;
  logic [   Buffers-1:0] busy_q;
  logic                  buffer_free_valid;
  logic [BufferBits-1:0] buffer_free;

  assign pick_request = (!active_q && !busy_q[write_buffer_q]) ? source_valid : '0;
  assign grant = (pick != '0);

  cl_arb_rr #(
      .N(Sources)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (pick_request),
      .accept_i     (grant),
      .grant_o      (pick),
      .grant_index_o(pick_index)
  );

  // Column intake
  cl_dec_beat_t in_beat;
  cl_dec_head_t in_head;
  logic         in_take;
  logic         in_last;
  logic         in_stopped;

  assign in_beat = source_beat[grant_q];
  assign in_head = source_head[grant_q];
  assign in_take = active_q && source_valid[grant_q];
  assign in_last = in_take && in_beat.last;
  assign in_stopped = in_head.mem_error;

  always_comb begin
    source_ready = '0;
    if (active_q) source_ready[grant_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      grant_q <= '0;
      write_buffer_q <= '0;
      busy_q <= '0;
    end else begin
      if (grant) begin
        active_q <= 1'b1;
        grant_q  <= pick_index;
      end else if (in_last) begin
        active_q <= 1'b0;
        write_buffer_q <= write_buffer_q + 1'b1;
      end
      for (int unsigned b = 0; b < Buffers; b++) begin
        if (grant && (write_buffer_q == BufferBits'(b))) begin
          busy_q[b] <= 1'b1;
        end else if (buffer_free_valid && (buffer_free == BufferBits'(b))) begin
          busy_q[b] <= 1'b0;
        end
      end
    end
  end

  // Heads are taken with the grant, while the source holds them
  cl_dec_head_t [Buffers-1:0] head_q;
  logic         [Buffers-1:0] banked_q;

  always_ff @(posedge clk_i) begin
    if (grant) begin
      head_q[write_buffer_q]   <= source_head[pick_index];
      banked_q[write_buffer_q] <= (pick_index != SourceBits'(Rebuild));
    end
  end

  // Rebuild columns that cl_xor read with a double-bit error. The column
  // still goes through the checks, and the mark turns the decision into
  // MEMORY, which is known only after the last beat anyway.
  logic [Buffers-1:0] rebuild_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_bad_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Buffers; b++) begin
        if (grant && (write_buffer_q == BufferBits'(b))) begin
          rebuild_bad_q[b] <= 1'b0;
        end else if (in_take && (grant_q == SourceBits'(Rebuild)) && rebuild_error_i
                     && (write_buffer_q == BufferBits'(b))) begin
          rebuild_bad_q[b] <= 1'b1;
        end
      end
    end
  end

  // Registered column for the checks and the buffer. A stopped decode sends
  // a single beat, which goes to neither.
  logic                          beat_valid_q;
  cl_dec_beat_t                  beat_q;
  logic         [BufferBits-1:0] beat_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= in_take && !in_stopped;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      beat_q <= in_beat;
      beat_buffer_q <= write_buffer_q;
    end
  end

  // Checks
  logic                 syndrome_done;
  logic                 syndrome_zero;
  logic                 crc_done;
  logic                 crc_match;
  logic                 shortened_zero;
  logic                 count_done;
  logic [CountBits-1:0] corrected;

  cl_post_syndrome u_syndrome (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_valid_i (beat_valid_q),
      .beat_column_i(beat_q.column),
      .beat_hard_i  (beat_q.hard),
      .done_o       (syndrome_done),
      .zero_o       (syndrome_zero)
  );

  cl_post_crc u_crc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .beat_valid_i    (beat_valid_q),
      .beat_column_i   (beat_q.column),
      .beat_hard_i     (beat_q.hard),
      .done_o          (crc_done),
      .match_o         (crc_match),
      .shortened_zero_o(shortened_zero)
  );

  cl_post_count u_count (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (beat_valid_q),
      .beat_column_i (beat_q.column),
      .beat_hard_i   (beat_q.hard),
      .beat_channel_i(beat_q.channel),
      .done_o        (count_done),
      .count_o       (corrected)
  );

  // Decisions, in buffer order. A stopped decode is decided as soon as it is
  // the oldest, because the checks never see it.
  logic             [   Buffers-1:0] stopped_q;
  logic                              syndrome_seen_q;
  logic                              crc_seen_q;
  logic                              count_seen_q;
  logic                              decide_checked;
  logic                              decide_stopped;
  logic                              decide_bad;
  logic                              decide;
  logic             [BufferBits-1:0] decide_buffer_q;
  cl_dec_head_t                      decide_head;
  cl_post_outcome_e                  decide_outcome;
  logic                              decide_internal;

  assign decide_checked = syndrome_seen_q && crc_seen_q && count_seen_q;
  assign decide_stopped = stopped_q[decide_buffer_q];
  assign decide_bad = rebuild_bad_q[decide_buffer_q];
  assign decide = decide_checked || decide_stopped;
  assign decide_head = head_q[decide_buffer_q];

  always_comb begin
    decide_outcome = CL_POST_ITER_LIMIT;
    if (decide_stopped || decide_bad) begin
      decide_outcome = CL_POST_MEMORY;
    end else if (syndrome_zero) begin
      if (decide_head.ctx.xor_member) begin
        decide_outcome = CL_POST_ACCUMULATED;
      end else if (crc_match && shortened_zero) begin
        decide_outcome = CL_POST_DELIVERED;
      end else begin
        decide_outcome = CL_POST_MISCORRECTION;
      end
    end
  end

  // A converged decode always has a zero syndrome, so a converged decode that
  // fails here is an internal fault. It still fails the step. The rebuild
  // reports converged without a decode, so it is left out.
  assign decide_internal = !decide_stopped && !syndrome_zero && decide_head.converged
                         && banked_q[decide_buffer_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= '0;
      syndrome_seen_q <= 1'b0;
      crc_seen_q <= 1'b0;
      count_seen_q <= 1'b0;
      decide_buffer_q <= '0;
    end else begin
      syndrome_seen_q <= !decide_checked && (syndrome_seen_q || syndrome_done);
      crc_seen_q <= !decide_checked && (crc_seen_q || crc_done);
      count_seen_q <= !decide_checked && (count_seen_q || count_done);
      if (decide) decide_buffer_q <= decide_buffer_q + 1'b1;
      for (int unsigned b = 0; b < Buffers; b++) begin
        if (in_take && in_stopped && (write_buffer_q == BufferBits'(b))) begin
          stopped_q[b] <= 1'b1;
        end else if (decide_stopped && (decide_buffer_q == BufferBits'(b))) begin
          stopped_q[b] <= 1'b0;
        end
      end
    end
  end

  // Abort. A codeword whose output pass had begun in an engine is not stopped
  // there, and neither is a rebuild that is already streaming, so either can
  // reach us after our acknowledge. We drop every codeword of the aborted job
  // generation that is granted until cl_dmem and cl_xor have acknowledged the
  // abort too. cl_dmem waits for every bank of the job, and we release a bank
  // only after its codeword's last beat, while cl_xor waits for its stream to
  // end, so nothing of that generation can arrive once both are in.
  logic                     granted_q;
  cl_jobref_t               granted_owner;
  logic                     late_hit;
  logic       [Buffers-1:0] dropped_q;
  logic       [Buffers-1:0] abort_match;
  logic       [Buffers-1:0] pending_match;
  logic                     abort_pending_q;
  cl_jobref_t               abort_owner_q;
  logic                     abort_ack_q;
  logic                     abort_done;
  logic                     late_open_q;
  logic                     dmem_acked_q;
  logic                     xor_acked_q;
  logic                     late_close;

  assign granted_owner = head_q[write_buffer_q].ctx.owner;
  assign late_hit = granted_q && late_open_q && (granted_owner == abort_owner_q);
  assign late_close = late_open_q && (dmem_acked_q || dmem_abort_ack_i)
                    && (xor_acked_q || xor_abort_ack_i);

  for (genvar b = 0; b < Buffers; b++) begin : gen_abort_match
    assign abort_match[b]   = abort_i.valid && busy_q[b] && (head_q[b].ctx.owner == abort_i.owner);
    assign pending_match[b] = busy_q[b] && (head_q[b].ctx.owner == abort_owner_q);
  end

  assign abort_done = abort_pending_q && (pending_match == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
      dropped_q <= '0;
      abort_pending_q <= 1'b0;
      abort_owner_q <= '0;
      abort_ack_q <= 1'b0;
      late_open_q <= 1'b0;
      dmem_acked_q <= 1'b0;
      xor_acked_q <= 1'b0;
    end else begin
      granted_q <= grant;
      for (int unsigned b = 0; b < Buffers; b++) begin
        if ((grant && (write_buffer_q == BufferBits'(b)))
            || (buffer_free_valid && (buffer_free == BufferBits'(b)))) begin
          dropped_q[b] <= 1'b0;
        end else if (abort_match[b] || (late_hit && (write_buffer_q == BufferBits'(b)))) begin
          dropped_q[b] <= 1'b1;
        end
      end
      abort_ack_q <= abort_done;
      if (abort_i.valid) begin
        abort_pending_q <= 1'b1;
        abort_owner_q   <= abort_i.owner;
      end else if (abort_done) begin
        abort_pending_q <= 1'b0;
      end

      // Late codeword window
      if (abort_i.valid) begin
        late_open_q  <= 1'b1;
        dmem_acked_q <= 1'b0;
        xor_acked_q  <= 1'b0;
      end else begin
        if (late_close) late_open_q <= 1'b0;
        if (dmem_abort_ack_i) dmem_acked_q <= 1'b1;
        if (xor_abort_ack_i) xor_acked_q <= 1'b1;
      end
    end
  end

  assign abort_ack_o = abort_ack_q;

  // Buffers, data out, member readout and results
  cl_post_out u_out (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .column_valid_i      (beat_valid_q),
      .column_buffer_i     (beat_buffer_q),
      .column_index_i      (beat_q.column),
      .column_data_i       (beat_q.hard),
      .record_valid_i      (decide),
      .record_buffer_i     (decide_buffer_q),
      .record_head_i       (decide_head),
      .record_banked_i     (banked_q[decide_buffer_q]),
      .record_outcome_i    (decide_outcome),
      .record_internal_i   (decide_internal),
      .record_shortened_i  (!decide_stopped && !shortened_zero),
      .record_corrected_i  (decide_stopped ? '0 : corrected),
      .dropped_i           (dropped_q),
      .buffer_free_valid_o (buffer_free_valid),
      .buffer_free_o       (buffer_free),
      .bank_release_valid_o(bank_release_valid_o),
      .bank_release_o      (bank_release_o),
      .post_result_valid_o (post_result_valid_o),
      .post_result_ready_i (post_result_ready_i),
      .post_result_o       (post_result_o),
      .xor_beat_valid_o    (xor_beat_valid_o),
      .xor_beat_ready_i    (xor_beat_ready_i),
      .xor_beat_o          (xor_beat_o),
      .wr_req_valid_o      (wr_req_valid_o),
      .wr_req_ready_i      (wr_req_ready_i),
      .wr_req_o            (wr_req_o),
      .wr_data_valid_o     (wr_data_valid_o),
      .wr_data_ready_i     (wr_data_ready_i),
      .wr_data_o           (wr_data_o),
      .wr_resp_valid_i     (wr_resp_valid_i),
      .wr_resp_ready_o     (wr_resp_ready_o),
      .wr_resp_error_i     (wr_resp_error_i),
      .inject_i            (inject_i),
      .inject_done_o       (inject_done_o),
      .mem_corrected_o     (mem_corrected_o),
      .mem_uncorrected_o   (mem_uncorrected_o),
      .miscorrection_o     (miscorrection_o),
      .log_valid_o         (log_valid_o),
      .log_ready_i         (log_ready_i),
      .log_o               (log_o)
  );

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i, beat_q.last};

  // Codeword framing and bank ownership
  cl_column_t               expected_column_q;
  logic       [Buffers-1:0] filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_column_q <= '0;
      filled_q <= '0;
    end else begin
      if (in_take) begin
        expected_column_q <= in_beat.last ? '0 : in_beat.column + 1'b1;
      end
      for (int unsigned b = 0; b < Buffers; b++) begin
        if (in_last && (write_buffer_q == BufferBits'(b))) begin
          filled_q[b] <= 1'b1;
        end else if (buffer_free_valid && (buffer_free == BufferBits'(b))) begin
          filled_q[b] <= 1'b0;
        end
      end
    end
  end

  for (genvar s = 0; s < Sources; s++) begin : gen_source_checks
    `CL_ASSERT(cl_post_in_stable,
               (source_valid[s] && !source_ready[s]) |=> (source_valid[s] && $stable(
                   source_head[s]
               ) && $stable(
                   source_beat[s]
               )))
  end

  `CL_ASSERT_KNOWN(cl_post_in_valid_known, source_valid)
  `CL_ASSERT_KNOWN(cl_post_result_ready_known, post_result_ready_i)
  `CL_ASSERT_KNOWN(cl_post_abort_known, abort_i.valid)
  `CL_ASSERT(cl_post_in_column_order,
             (in_take && !in_stopped) |-> (in_beat.column == expected_column_q))
  `CL_ASSERT(
      cl_post_in_last_column,
      (in_take && !in_stopped) |-> (in_beat.last == (in_beat.column == cl_column_t'(CL_COLUMNS - 1))))
  `CL_ASSERT(cl_post_in_stopped_single,
             (in_take && in_stopped) |-> (in_beat.last && (expected_column_q == '0)))
  `CL_ASSERT(cl_post_in_head_constant, in_take |-> (in_head == head_q[write_buffer_q]))
  `CL_ASSERT(cl_post_rebuild_no_stop,
             (in_take && (grant_q == SourceBits'(Rebuild))) |-> !in_stopped)
  `CL_ASSERT_KNOWN(cl_post_rebuild_error_known, rebuild_valid_i ? rebuild_error_i : 1'b0)
  `CL_ASSERT(cl_post_rebuild_bad_decided_whole,
             (decide && decide_bad) |-> (decide_checked && !banked_q[decide_buffer_q]))
  `CL_ASSERT(cl_post_grant_free_buffer, grant |-> !busy_q[write_buffer_q])
  `CL_ASSERT(cl_post_free_after_codeword, buffer_free_valid |-> filled_q[buffer_free])
  `CL_ASSERT(cl_post_release_after_codeword,
             decide |-> !(active_q && (write_buffer_q == decide_buffer_q)))
  `CL_ASSERT(cl_post_stopped_alone,
             decide_stopped |-> !(syndrome_seen_q || crc_seen_q || count_seen_q))
  `CL_ASSERT(cl_post_syndrome_in_step, !(syndrome_done && syndrome_seen_q))
  `CL_ASSERT(cl_post_crc_in_step, !(crc_done && crc_seen_q))
  `CL_ASSERT(cl_post_count_in_step, !(count_done && count_seen_q))
  `CL_ASSERT(cl_post_free_busy, buffer_free_valid |-> busy_q[buffer_free])
  `CL_ASSERT(cl_post_abort_one_at_a_time, abort_i.valid |-> !abort_pending_q)
  `CL_ASSERT(cl_post_ack_once, abort_ack_q |-> !abort_pending_q)
  `CL_ASSERT(cl_post_dropped_busy, (dropped_q & ~busy_q) == '0)

  // Late codeword window
  `CL_ASSERT_KNOWN(cl_post_late_ack_known, {dmem_abort_ack_i, xor_abort_ack_i})
  `CL_ASSERT(cl_post_late_abort_alone, abort_i.valid |-> !late_open_q)
  `CL_ASSERT(cl_post_late_dmem_ack_once, dmem_abort_ack_i |-> (late_open_q && !dmem_acked_q))
  `CL_ASSERT(cl_post_late_xor_ack_once, xor_abort_ack_i |-> (late_open_q && !xor_acked_q))
  `CL_ASSERT(cl_post_late_intake_over,
             late_close |-> !(active_q && (in_head.ctx.owner == abort_owner_q)))
  for (genvar s = 0; s < Sources; s++) begin : gen_late_checks
    `CL_ASSERT(cl_post_late_source_quiet,
               late_close |-> !(source_valid[s] && (source_head[s].ctx.owner == abort_owner_q)))
  end

endmodule
