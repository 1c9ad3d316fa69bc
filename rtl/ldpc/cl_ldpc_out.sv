// Codeword hand-over of one engine: APP initialization and output pass
//
// A codeword taken on eng_start is loaded column by column from its LLR bank
// into the APP memory and then decoded. When decoding ends the codeword moves
// to the output pass, which reads the APP memory and the LLR bank column by
// column, while the next codeword's initialization follows it on the shared
// LLR read port and writes a column only after the output pass has read it.
// Before the output pass a check sweep reads every APP and LLR column once,
// so no beat leaves before the codeword is known to be free of double-bit
// errors. A codeword with such an error, found in initialization, decoding
// or the check sweep, goes out as its head with mem_error set and a single
// beat. An abort frees the decode slot of a codeword that is being
// initialized or decoded, and lets an output pass that has begun run to its
// end.
`include "cl_assert.svh"

module cl_ldpc_out
  import cl_code_pkg::*;
  import cl_pkg::*;
  import cl_ldpc_pkg::*;
#(
    parameter logic ENGINE = 1'b0
) (
    input logic     clk_i,
    input logic     rst_ni,
    input cl_iter_t iter_limit_i,

    // Bank hand-over
    input  logic          eng_start_valid_i,
    output logic          eng_start_ready_o,
    input  cl_eng_start_t eng_start_i,

    // LLR bank read
    output logic                              llr_rd_en_o,
    output logic                              llr_rd_bank_o,
    output cl_column_t                        llr_rd_column_o,
    input  logic       [CL_Z*CL_LLR_BITS-1:0] llr_rd_data_i,
    input  logic                              llr_rd_uncorrected_i,

    // Decode control
    output logic     decode_start_o,
    output cl_iter_t iter_limit_o,
    input  logic     decode_done_i,
    input  cl_iter_t iterations_i,
    input  logic     converged_i,
    input  logic     mem_error_i,
    input  cl_mem_e  mem_i,
    output logic     decode_abort_o,
    input  logic     decode_idle_i,

    // Abort request and acknowledge
    input  cl_ldpc_abort_t     abort_i,
    output cl_ldpc_abort_ack_t abort_ack_o,

    // APP access
    output logic       pass_read_o,
    output cl_column_t pass_read_column_o,
    output logic       init_read_o,
    output logic       init_write_o,
    output cl_column_t init_write_column_o,
    input  cl_lanes_t  hard_i,
    input  logic       app_uncorrected_i,

    // Decoded codeword
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output cl_dec_head_t out_head_o,
    output cl_dec_beat_t out_beat_o,
    output logic         decode_done_o
);

  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatCountBits = $clog2(BeatDepth + 1);
  localparam cl_column_t LastColumn = cl_column_t'(CL_COLUMNS - 1);
  localparam cl_column_t Columns = cl_column_t'(CL_COLUMNS);
  // LLR read to APP write, APP read to rotated data, and read to flags. An
  // APP read request is registered in the lane groups first.
  localparam int unsigned InitLatency = CL_LLR_READ_LATENCY + 1;
  localparam int unsigned AppLatency = CL_EMEM_READ_LATENCY + 1;
  localparam int unsigned PassLatency = AppLatency + 2;
  localparam int unsigned CheckLatency = AppLatency;
  localparam int unsigned ChannelDelay = PassLatency - CL_LLR_READ_LATENCY;

  typedef struct packed {
    logic       valid;
    cl_column_t column;
  } column_stage_t;

  // Decode slot
  logic                                   ready_q;
  logic                                   dec_busy_q;
  cl_eng_start_t                          dec_info_q;
  cl_iter_t                               limit_q;
  cl_column_t                             init_column_q;
  logic                                   decoding_q;
  logic                                   finished_q;
  cl_iter_t                               iterations_q;
  logic                                   converged_q;
  logic                                   error_q;
  cl_mem_e                                error_mem_q;
  logic                                   start_q;
  logic                                   done_q;
  column_stage_t      [  InitLatency-1:0] init_stage_q;
  logic                                   init_error;

  // Output slot
  logic                                   out_busy_q;
  cl_dec_head_t                           head_q;
  logic                                   out_bank_q;
  cl_column_t                             out_column_q;
  logic               [BeatCountBits-1:0] out_credit_q;
  column_stage_t      [  PassLatency-1:0] out_stage_q;
  cl_lanes_t          [ ChannelDelay-1:0] channel_q;
  logic                                   prefer_init_q;

  // Check sweep and the single beat of a codeword with an error
  logic                                   checking_q;
  cl_column_t                             check_column_q;
  logic               [ CheckLatency-1:0] check_stage_q;
  logic                                   check_error_q;
  logic                                   check_llr_error_q;
  cl_mem_e                                check_mem_q;
  logic                                   check_end;
  logic                                   grant_check;
  logic                                   error_beat_q;
  logic                                   error_push;

  // Abort
  logic                                   abort_wait_q;
  cl_ldpc_abort_ack_t                     abort_ack_q;
  logic                                   abort_take;
  logic                                   abort_match;
  logic                                   abort_free;

  logic                                   take;
  logic                                   handover;
  logic                                   init_want;
  logic                                   out_want;
  logic                                   grant_out;
  logic                                   grant_init;
  logic                                   init_last_write;
  logic                                   beat_push;
  logic                                   beat_push_ready;
  logic                                   beat_pop;
  logic               [BeatCountBits-1:0] beat_count;
  cl_dec_beat_t                           beat;
  cl_lanes_t                              channel_d;
  cl_iter_t                               limit_cfg;

  assign take = eng_start_valid_i && ready_q;

  // An abort is taken one at a time, and neither in the cycle that takes a
  // bank nor in the one that starts its decode, so it always sees a settled
  // slot and the control never sees start and abort together. A decode in
  // progress is stopped through the control, and the slot is freed once the
  // control is idle again. Anything else in the slot is freed at once.
  assign abort_take = abort_i.valid && !abort_wait_q && !abort_ack_q.ack && !take && !start_q;
  assign abort_match = dec_busy_q && !handover && (dec_info_q.ctx.owner == abort_i.owner);
  assign decode_abort_o = abort_take && abort_match && decoding_q && !decode_done_i;
  assign abort_free = (abort_take && abort_match && !decode_abort_o) ||
                      (abort_wait_q && decode_idle_i);
  assign handover = finished_q && !out_busy_q;
  assign init_last_write = init_stage_q[InitLatency-1].valid &&
                           (init_stage_q[InitLatency-1].column == LastColumn);

  // A double-bit error in the LLR bank ends the initialization, and the
  // codeword goes out without a decode
  assign init_error = init_stage_q[CL_LLR_READ_LATENCY-1].valid && llr_rd_uncorrected_i &&
                      !abort_free && !finished_q;

  // Limit sampled when the bank is taken, held inside 1 to 20
  always_comb begin
    limit_cfg = iter_limit_i;
    if (limit_cfg == '0) limit_cfg = cl_iter_t'(1);
    if (limit_cfg > cl_iter_t'(CL_ITER_MAX)) limit_cfg = cl_iter_t'(CL_ITER_MAX);
  end

  // Initialization never overtakes the output pass on the LLR port
  assign init_want = dec_busy_q && !decoding_q && !finished_q && (init_column_q != Columns) &&
                     (!out_busy_q || (init_column_q < out_column_q));
  assign out_want = out_busy_q && !checking_q && (out_column_q != Columns) &&
                    (out_credit_q != BeatCountBits'(BeatDepth));
  assign grant_out = out_want && (!init_want || !prefer_init_q);
  assign grant_init = init_want && !grant_out;

  // The check sweep holds back the output pass and with it the next
  // initialization, so it has both read ports to itself
  assign grant_check = checking_q && (check_column_q != Columns);
  assign check_end = checking_q && (check_column_q == Columns) && !(|check_stage_q);

  assign llr_rd_en_o = grant_out || grant_init || grant_check;
  assign llr_rd_bank_o = (grant_out || grant_check) ? out_bank_q : dec_info_q.bank;
  assign llr_rd_column_o = grant_check ? check_column_q : grant_out ? out_column_q : init_column_q;

  assign pass_read_o = grant_out || grant_check;
  assign pass_read_column_o = grant_check ? check_column_q : out_column_q;
  assign init_read_o = grant_init;
  assign init_write_o = init_stage_q[InitLatency-1].valid;
  assign init_write_column_o = init_stage_q[InitLatency-1].column;

  // Decode slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      dec_busy_q <= 1'b0;
      dec_info_q <= '0;
      limit_q <= cl_iter_t'(1);
      init_column_q <= '0;
      decoding_q <= 1'b0;
      finished_q <= 1'b0;
      iterations_q <= '0;
      converged_q <= 1'b0;
      error_q <= 1'b0;
      error_mem_q <= CL_MEM_LLR;
      start_q <= 1'b0;
      done_q <= 1'b0;
      init_stage_q <= '0;
    end else begin
      ready_q <= !(dec_busy_q || take) || handover || abort_free;
      start_q <= init_last_write && !abort_free && !init_error && !finished_q;
      done_q <= (decode_done_i && !abort_free) || init_error;
      init_stage_q[0] <= '{
          valid: grant_init && !abort_free && !init_error,
          column: init_column_q
      };
      for (int unsigned i = 1; i < InitLatency; i++) begin
        init_stage_q[i] <= (abort_free || init_error) ? '0 : init_stage_q[i-1];
      end

      if (take) begin
        dec_busy_q <= 1'b1;
        dec_info_q <= eng_start_i;
        limit_q <= limit_cfg;
        init_column_q <= '0;
      end else if (handover) begin
        dec_busy_q <= 1'b0;
        finished_q <= 1'b0;
      end

      if (grant_init) init_column_q <= init_column_q + 1'b1;
      if (start_q) decoding_q <= 1'b1;
      if (decode_done_i) begin
        decoding_q   <= 1'b0;
        finished_q   <= 1'b1;
        iterations_q <= iterations_i;
        converged_q  <= converged_i;
        error_q      <= mem_error_i;
        error_mem_q  <= mem_i;
      end
      if (init_error) begin
        finished_q   <= 1'b1;
        iterations_q <= '0;
        converged_q  <= 1'b0;
        error_q      <= 1'b1;
        error_mem_q  <= CL_MEM_LLR;
      end

      if (take) error_q <= 1'b0;
      if (abort_free) begin
        dec_busy_q <= 1'b0;
        decoding_q <= 1'b0;
        finished_q <= 1'b0;
      end
    end
  end

  // Abort acknowledge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_wait_q <= 1'b0;
      abort_ack_q  <= '0;
    end else begin
      abort_ack_q <= '0;
      if (decode_abort_o) begin
        abort_wait_q <= 1'b1;
      end else if (abort_wait_q && decode_idle_i) begin
        abort_wait_q <= 1'b0;
        abort_ack_q  <= '{ack: 1'b1, stopped: 1'b1, bank: dec_info_q.bank};
      end else if (abort_take) begin
        abort_ack_q <= '{ack: 1'b1, stopped: abort_match, bank: dec_info_q.bank};
      end
    end
  end

  // Output slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_busy_q <= 1'b0;
      head_q <= '0;
      out_bank_q <= 1'b0;
      out_column_q <= '0;
      out_credit_q <= '0;
      out_stage_q <= '0;
      prefer_init_q <= 1'b0;
      checking_q <= 1'b0;
      check_column_q <= '0;
      check_stage_q <= '0;
      check_error_q <= 1'b0;
      check_llr_error_q <= 1'b0;
      check_mem_q <= CL_MEM_APP;
      error_beat_q <= 1'b0;
    end else begin
      out_stage_q[0] <= '{valid: grant_out, column: out_column_q};
      for (int unsigned i = 1; i < PassLatency; i++) out_stage_q[i] <= out_stage_q[i-1];
      out_credit_q <= out_credit_q + BeatCountBits'(grant_out || error_push) -
                      BeatCountBits'(beat_pop);

      // Check sweep
      check_stage_q <= {check_stage_q[CheckLatency-2:0], grant_check};
      check_llr_error_q <= llr_rd_uncorrected_i;
      if (grant_check) check_column_q <= check_column_q + 1'b1;
      if (check_stage_q[CheckLatency-1] && !check_error_q) begin
        if (app_uncorrected_i) begin
          check_error_q <= 1'b1;
          check_mem_q   <= CL_MEM_APP;
        end else if (check_llr_error_q) begin
          check_error_q <= 1'b1;
          check_mem_q   <= CL_MEM_LLR;
        end
      end
      if (check_end) begin
        checking_q <= 1'b0;
        if (check_error_q) begin
          head_q.mem_error <= 1'b1;
          head_q.mem       <= check_mem_q;
          head_q.converged <= 1'b0;
          out_column_q     <= Columns;
          error_beat_q     <= 1'b1;
        end
      end
      if (error_push) error_beat_q <= 1'b0;

      if (grant_out) begin
        out_column_q  <= out_column_q + 1'b1;
        prefer_init_q <= 1'b1;
      end else if (grant_init) begin
        prefer_init_q <= 1'b0;
      end

      if (handover) begin
        out_busy_q <= 1'b1;
        out_bank_q <= dec_info_q.bank;
        out_column_q <= error_q ? Columns : '0;
        checking_q <= !error_q;
        check_column_q <= '0;
        check_error_q <= 1'b0;
        error_beat_q <= error_q;
        head_q <= '{
            ctx: dec_info_q.ctx,
            bank: {ENGINE, dec_info_q.bank},
            iterations: iterations_q,
            converged: converged_q && !error_q,
            mem_error: error_q,
            mem: error_q ? error_mem_q : CL_MEM_APP,
            zero_count: dec_info_q.zero_count
        };
      end else if (beat_pop && out_beat_o.last) begin
        out_busy_q <= 1'b0;
      end
    end
  end

  // Channel hard decisions, aligned with the shifter output
  always_comb begin
    for (int unsigned r = 0; r < CL_Z; r++) begin
      channel_d[r] = llr_rd_data_i[r*CL_LLR_BITS+CL_LLR_BITS-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_stage_q[CL_LLR_READ_LATENCY-1].valid) channel_q[0] <= channel_d;
    for (int unsigned i = 1; i < ChannelDelay; i++) begin
      if (out_stage_q[CL_LLR_READ_LATENCY-1+i].valid) channel_q[i] <= channel_q[i-1];
    end
  end

  // Beat queue. The single beat of a codeword with an error is the last
  // column with no data.
  assign error_push = error_beat_q && (out_credit_q != BeatCountBits'(BeatDepth));
  assign beat_push  = out_stage_q[PassLatency-1].valid || error_push;
  always_comb begin
    if (error_push) begin
      beat = '{column: LastColumn, last: 1'b1, hard: '0, channel: '0};
    end else begin
      beat = '{
          column: out_stage_q[PassLatency-1].column,
          last: (out_stage_q[PassLatency-1].column == LastColumn),
          hard: hard_i,
          channel: channel_q[ChannelDelay-1]
      };
    end
  end
  assign beat_pop = out_valid_o && out_ready_i;

  cl_fifo #(
      .T    (cl_dec_beat_t),
      .DEPTH(BeatDepth)
  ) u_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(beat_push),
      .push_ready_o(beat_push_ready),
      .push_data_i (beat),
      .pop_valid_o (out_valid_o),
      .pop_ready_i (out_ready_i),
      .pop_data_o  (out_beat_o),
      .count_o     (beat_count)
  );

  assign out_head_o = head_q;
  assign eng_start_ready_o = ready_q;
  assign decode_start_o = start_q;
  assign iter_limit_o = limit_q;
  assign decode_done_o = done_q;
  assign abort_ack_o = abort_ack_q;

  // Assertions
  `CL_ASSERT_INIT(cl_ldpc_out_latency,
                  (CL_LLR_READ_LATENCY == CL_EMEM_READ_LATENCY) && (PassLatency == InitLatency + 2))
  `CL_ASSERT_STABLE(cl_ldpc_out_start_stable, eng_start_valid_i, eng_start_ready_o, eng_start_i)
  `CL_ASSERT_STABLE(cl_ldpc_out_beat_stable, out_valid_o, out_ready_i, out_beat_o)
  `CL_ASSERT(cl_ldpc_out_head_stable, out_valid_o |=> (!out_valid_o || $stable(out_head_o) || $past
                                      (beat_pop && out_beat_o.last)))
  `CL_ASSERT(cl_ldpc_out_push_room, beat_push |-> beat_push_ready)
  `CL_ASSERT(cl_ldpc_out_credit_cover, out_credit_q >= beat_count)
  `CL_ASSERT(cl_ldpc_out_one_port_user, $onehot0({grant_out, grant_init, grant_check}))
  `CL_ASSERT(cl_ldpc_out_error_beat_alone, error_push |-> !out_stage_q[PassLatency-1].valid)
  `CL_ASSERT(cl_ldpc_out_error_no_start, init_error |-> !(start_q || decoding_q))
  `CL_ASSERT(cl_ldpc_out_init_behind, (grant_init && out_busy_q) |-> (init_column_q < out_column_q))
  `CL_ASSERT(cl_ldpc_out_done_when_decoding, decode_done_i |-> decoding_q)
  `CL_ASSERT(cl_ldpc_out_ready_idle, eng_start_ready_o |-> !dec_busy_q)
  `CL_ASSERT_KNOWN(cl_ldpc_out_valid_known, {out_valid_o, eng_start_ready_o, llr_rd_en_o})
  `CL_ASSERT_KNOWN(cl_ldpc_out_abort_known, {abort_i.valid, abort_ack_o.ack})
  `CL_ASSERT_STABLE(cl_ldpc_out_abort_stable, abort_i.valid, abort_ack_o.ack, abort_i)
  `CL_ASSERT(cl_ldpc_out_abort_no_done, abort_wait_q |-> !decode_done_i)
  `CL_ASSERT(cl_ldpc_out_abort_slot, abort_wait_q |-> (dec_busy_q && decoding_q))

endmodule
