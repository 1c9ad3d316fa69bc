// Sense data ingest: tag check, staging writes, sense taps and sense results
//
// The first beat of a response claims the awaited sense by its tag, and an
// unclaimed response is drained. A claimed sense is tapped beat by beat to
// cl_vref and cl_soft, packed two beats to one and written to its slot in
// bursts of up to 16 beats, each requested at its first beat, so a response
// that ends early is padded with zero beats to the requested length. A
// tracking FIFO holds the end of each response behind its bursts, so a sense
// is reported only once all of its writes are answered and its ones count
// from cl_vref has arrived.
`include "cl_assert.svh"

module cl_sense_ingest
  import cl_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_cfg_t                                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     enable_i,
    input  logic                                     sense_tvalid_i,
    output logic                                     sense_tready_o,
    input  logic           [ CL_SENSE_DATA_BITS-1:0] sense_tdata_i,
    input  logic                                     sense_tlast_i,
    input  cl_sense_user_t                           sense_tuser_i,
    output logic                                     claim_valid_o,
    output cl_tag_t                                  claim_tag_o,
    input  logic                                     claim_hit_i,
    input  cl_slot_t                                 claim_slot_i,
    input  cl_soft_slot_t                            claim_soft_slot_i,
    output logic                                     tap_valid_o,
    input  logic                                     tap_ready_i,
    output cl_sense_tap_t                            tap_o,
    input  logic                                     count_valid_i,
    input  cl_vref_count_t                           count_i,
    output logic                                     wr_req_valid_o,
    input  logic                                     wr_req_ready_i,
    output cl_axi_req_t                              wr_req_o,
    output logic                                     wr_data_valid_o,
    input  logic                                     wr_data_ready_i,
    output cl_beat_t                                 wr_data_o,
    input  logic                                     wr_resp_valid_i,
    output logic                                     wr_resp_ready_o,
    input  logic                                     wr_resp_error_i,
    output logic                                     burst_open_o,
    output cl_jobref_t                               burst_open_owner_o,
    output logic                                     burst_end_o,
    output cl_jobref_t                               burst_end_owner_o,
    output logic                                     meta_rd_en_o,
    output cl_job_t                                  meta_rd_job_o,
    input  logic           [CL_RETRY_INDEX_BITS-1:0] meta_entry_i,
    input  cl_offsets_t                              meta_offsets_i,
    output logic                                     done_valid_o,
    input  logic                                     done_ready_i,
    output cl_sense_done_t                           done_o,
    output logic                                     sense_error_o,
    output logic                                     log_valid_o,
    input  logic                                     log_ready_i,
    output cl_log_t                                  log_o
);

  localparam int unsigned BurstBeats = 16;
  localparam int unsigned BurstBits = $clog2(BurstBeats + 1);
  localparam int unsigned BeatCountBits = 10;
  localparam int unsigned PackedBits = $clog2(CL_CW_BEATS + 1);
  localparam int unsigned BeatBytesLog = $clog2(CL_AXI_STRB_BITS);
  localparam int unsigned DataDepth = 4;
  localparam int unsigned RequestDepth = 2;
  localparam int unsigned TrackDepth = 8;
  localparam int unsigned LogDepth = 2;
  localparam int unsigned TapDepth = 2;
  localparam int unsigned CountDepth = TrackDepth;
  localparam int unsigned CreditBits = CL_AXI_REQ_BEATS_BITS;
  localparam int unsigned LogBeatBits = 9;
  localparam int unsigned LogBeatsMax = (1 << LogBeatBits) - 1;
  localparam logic [CL_AXI_ADDR_BITS-1:0] JobStride = CL_SLOTS_PER_JOB * CL_CW_BYTES;
  localparam logic [CL_AXI_ADDR_BITS-1:0] SlotStride = CL_CW_BYTES;

  typedef logic [BeatCountBits-1:0] beat_count_t;

  function automatic logic is_soft_role(cl_role_t role);
    return (role >= CL_ROLE_SOFT_CENTER) && (role <= CL_ROLE_SOFT_PLUS2);
  endfunction

  // 2 x ones - N
  function automatic cl_disparity_t disparity(cl_count_t ones);
    return cl_disparity_t'({1'b0, ones, 1'b0}) - cl_disparity_t'(CL_N);
  endfunction

  // One entry per burst and one at the end of each response, merged when
  // they fall on the same beat
  typedef struct packed {
    logic             request;
    logic             last;
    cl_tag_t          tag;
    logic             hit;
    cl_slot_t         slot;
    cl_sense_status_e status;
    beat_count_t      beats;
  } track_t;

  // Receive state
  logic                                       in_response_q;
  cl_tag_t                                    tag_q;
  logic                                       hit_q;
  cl_slot_t                                   slot_q;
  cl_soft_slot_t                              soft_slot_q;
  beat_count_t                                beats_q;
  logic          [    CL_SENSE_DATA_BITS-1:0] low_q;
  logic          [            PackedBits-1:0] packed_q;
  logic          [             BurstBits-1:0] burst_left_q;
  logic                                       pad_q;

  logic                                       fire;
  logic                                       first;
  cl_tag_t                                    tag;
  logic                                       hit;
  cl_slot_t                                   slot;
  cl_soft_slot_t                              soft_slot;
  logic          [      CL_AXI_ADDR_BITS-1:0] base;
  beat_count_t                                index;
  beat_count_t                                beats_next;
  logic                                       write_beat;
  logic                                       open_burst;
  logic          [            PackedBits-1:0] slot_left;
  logic          [             BurstBits-1:0] burst_beats;
  logic          [             BurstBits-1:0] burst_left_next;

  // FIFO handshakes
  wire           [   $clog2(DataDepth+1)-1:0] unused_data_count;
  wire           [$clog2(RequestDepth+1)-1:0] unused_request_count;
  wire           [    $clog2(LogDepth+1)-1:0] unused_log_count;
  logic          [  $clog2(TrackDepth+1)-1:0] track_count;
  logic                                       data_push;
  logic                                       data_push_ready;
  cl_beat_t                                   data_push_beat;
  logic                                       data_valid;
  logic                                       request_push;
  logic                                       request_push_ready;
  cl_axi_req_t                                request_push_data;
  logic                                       track_push;
  logic                                       track_push_ready;
  track_t                                     track_push_data;
  logic                                       track_valid;
  logic                                       track_pop;
  track_t                                     track_head;
  logic                                       log_push;
  logic                                       log_push_ready;
  cl_log_t                                    log_push_data;
  wire           [    $clog2(TapDepth+1)-1:0] unused_tap_count;
  logic                                       tap_push;
  logic                                       tap_push_ready;
  cl_sense_tap_t                              tap_push_data;
  logic                                       tap_take;

  assign fire = sense_tvalid_i && sense_tready_o;
  assign first = !in_response_q;
  assign tag = first ? sense_tuser_i.tag : tag_q;
  assign hit = first ? claim_hit_i : hit_q;
  assign slot = first ? claim_slot_i : slot_q;
  assign soft_slot = first ? claim_soft_slot_i : soft_slot_q;
  // Slot address from the registered claim, off the path from the stream
  // through the claim lookup, because the first beat is never written
  assign base = cfg_i.staging_base + CL_AXI_ADDR_BITS'(tag_q.job) * JobStride
      + CL_AXI_ADDR_BITS'(slot_q) * SlotStride;
  assign index = first ? '0 : beats_q;
  assign beats_next = (index == '1) ? index : index + 1'b1;

  // Packing and bursts. The first beat of a response is never written, so
  // the write decision uses only the registered claim.
  assign write_beat = fire && in_response_q && beats_q[0] && hit_q
      && (packed_q < PackedBits'(CL_CW_BEATS));
  assign open_burst = write_beat && (burst_left_q == '0);
  assign slot_left = PackedBits'(CL_CW_BEATS) - packed_q;
  assign burst_beats = (slot_left >= PackedBits'(BurstBeats)) ? BurstBits'(BurstBeats)
                                                              : BurstBits'(slot_left);

  always_comb begin
    burst_left_next = burst_left_q;
    if (open_burst) begin
      burst_left_next = burst_beats - 1'b1;
    end else if (write_beat || (pad_q && data_push_ready)) begin
      burst_left_next = burst_left_q - 1'b1;
    end
  end

  assign sense_tready_o = enable_i && !pad_q && data_push_ready && request_push_ready
      && track_push_ready && tap_push_ready;

  assign claim_valid_o = fire && first;
  assign claim_tag_o = sense_tuser_i.tag;

  assign data_push = write_beat || (pad_q && data_push_ready);
  assign data_push_beat = pad_q ? '0 : {sense_tdata_i, low_q};

  assign request_push = open_burst;
  assign request_push_data = '{
          addr: base + (CL_AXI_ADDR_BITS'(packed_q) << BeatBytesLog),
          beats: CL_AXI_REQ_BEATS_BITS'(burst_beats)
      };

  assign track_push = open_burst || (fire && sense_tlast_i);
  assign track_push_data = '{
          request: open_burst,
          last: fire && sense_tlast_i,
          tag: tag,
          hit: hit,
          slot: slot,
          status: sense_tuser_i.status,
          beats: beats_next
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_response_q <= 1'b0;
      tag_q <= '0;
      hit_q <= 1'b0;
      slot_q <= '0;
      soft_slot_q <= '0;
      beats_q <= '0;
      packed_q <= '0;
      burst_left_q <= '0;
      pad_q <= 1'b0;
    end else begin
      if (fire) begin
        in_response_q <= !sense_tlast_i;
        beats_q <= beats_next;
        if (first) begin
          tag_q <= sense_tuser_i.tag;
          hit_q <= claim_hit_i;
          slot_q <= claim_slot_i;
          soft_slot_q <= claim_soft_slot_i;
        end
        if (first) begin
          packed_q <= '0;
        end else if (write_beat) begin
          packed_q <= packed_q + 1'b1;
        end
        pad_q <= sense_tlast_i && (burst_left_next != '0);
      end else if (pad_q && (burst_left_next == '0)) begin
        pad_q <= 1'b0;
      end
      burst_left_q <= burst_left_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire && !index[0]) low_q <= sense_tdata_i;
  end

  // Sense taps. Beats past the codeword are not tapped unless they end the
  // response, and a failed status ends it without data.
  logic tap_data;
  logic tap_end;

  assign tap_data = (index < beat_count_t'(CL_SENSE_BEATS))
      && !(sense_tlast_i && (sense_tuser_i.status != CL_SENSE_OK));
  assign tap_end = sense_tlast_i;
  assign tap_push = fire && hit && (tap_data || tap_end);

  always_comb begin
    tap_push_data = '0;
    tap_push_data.owner = '{job: tag.job, gen: tag.gen};
    tap_push_data.role = tag.role;
    tap_push_data.soft_slot = soft_slot;
    tap_push_data.beat = tap_data ? CL_SENSE_BEAT_BITS'(index) : '0;
    tap_push_data.data_valid = tap_data;
    tap_push_data.last = tap_end;
    tap_push_data.ok = tap_end && (sense_tuser_i.status == CL_SENSE_OK)
        && (index == beat_count_t'(CL_SENSE_BEATS - 1));
    tap_push_data.data = sense_tdata_i;
  end

  cl_fifo #(
      .T    (cl_sense_tap_t),
      .DEPTH(TapDepth)
  ) u_tap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(tap_push),
      .push_ready_o(tap_push_ready),
      .push_data_i (tap_push_data),
      .pop_valid_o (tap_valid_o),
      .pop_ready_i (tap_take),
      .pop_data_o  (tap_o),
      .count_o     (unused_tap_count)
  );

  // Only cl_soft can hold a tap back, and only one of a soft role
  assign tap_take = tap_valid_o && (tap_ready_i || !is_soft_role(tap_o.role));

  // Ones counts from cl_vref, a fixed number of cycles after each last tap
  typedef struct packed {
    logic    valid;
    cl_tag_t tag;
    logic    ok;
  } count_expect_t;

  count_expect_t [CL_VREF_COUNT_LATENCY-1:0] expect_q;
  count_expect_t                             expect_now;
  wire           [ $clog2(CountDepth+1)-1:0] ones_count;
  logic                                      ones_push_ready;
  logic                                      ones_valid;
  logic                                      ones_pop;
  cl_count_t                                 ones_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q[0] <= '{
          valid: tap_take && tap_o.last,
          tag: '{job: tap_o.owner.job, role: tap_o.role, gen: tap_o.owner.gen},
          ok: tap_o.ok
      };
      for (int unsigned i = 1; i < CL_VREF_COUNT_LATENCY; i++) begin
        expect_q[i] <= expect_q[i-1];
      end
    end
  end

  assign expect_now = expect_q[CL_VREF_COUNT_LATENCY-1];

  // The count is taken when it is due, so a count that does not come still
  // gives a (wrong) disparity and the assertions below catch it
  cl_fifo #(
      .T    (cl_count_t),
      .DEPTH(CountDepth)
  ) u_ones (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(expect_now.valid),
      .push_ready_o(ones_push_ready),
      .push_data_i (count_i.ones),
      .pop_valid_o (ones_valid),
      .pop_ready_i (ones_pop),
      .pop_data_o  (ones_head),
      .count_o     (ones_count)
  );

  // Staging writes
  logic [CreditBits-1:0] credit_q;
  logic                  request_fire;
  logic                  data_fire;

  cl_fifo #(
      .T    (cl_beat_t),
      .DEPTH(DataDepth)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(data_push),
      .push_ready_o(data_push_ready),
      .push_data_i (data_push_beat),
      .pop_valid_o (data_valid),
      .pop_ready_i (data_fire),
      .pop_data_o  (wr_data_o),
      .count_o     (unused_data_count)
  );

  cl_fifo #(
      .T    (cl_axi_req_t),
      .DEPTH(RequestDepth)
  ) u_request (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(request_push),
      .push_ready_o(request_push_ready),
      .push_data_i (request_push_data),
      .pop_valid_o (wr_req_valid_o),
      .pop_ready_i (wr_req_ready_i),
      .pop_data_o  (wr_req_o),
      .count_o     (unused_request_count)
  );

  // Data beats go only after their burst request has been taken
  assign request_fire = wr_req_valid_o && wr_req_ready_i;
  assign wr_data_valid_o = data_valid && (credit_q != '0);
  assign data_fire = wr_data_valid_o && wr_data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + (request_fire ? wr_req_o.beats : '0) - CreditBits'(data_fire);
    end
  end

  // Tracking
  logic           finish_ok;
  logic           finish;
  logic           write_error_q;
  logic           write_error;
  logic           f_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  track_t         f_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           f_write_error_q;
  logic           done_valid_q;
  cl_sense_done_t done_q;
  logic           sense_error_q;
  cl_count_t      f_ones_q;

  cl_fifo #(
      .T    (track_t),
      .DEPTH(TrackDepth)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(track_push),
      .push_ready_o(track_push_ready),
      .push_data_i (track_push_data),
      .pop_valid_o (track_valid),
      .pop_ready_i (track_pop),
      .pop_data_o  (track_head),
      .count_o     (track_count)
  );

  assign finish_ok = !f_valid_q && !done_valid_q && log_push_ready
      && (!track_head.hit || ones_valid);
  assign wr_resp_ready_o = track_valid && track_head.request && (!track_head.last || finish_ok);
  assign track_pop = track_head.request ? (wr_resp_valid_i && wr_resp_ready_o)
                                        : (track_valid && finish_ok);
  assign finish = track_pop && track_head.last;
  assign ones_pop = finish && track_head.hit;
  assign write_error = write_error_q || (track_head.request && wr_resp_error_i);

  // Staging bursts from their opening to their write response
  assign burst_open_o = open_burst;
  assign burst_open_owner_o = '{job: tag.job, gen: tag.gen};
  assign burst_end_o = wr_resp_valid_i && wr_resp_ready_o;
  assign burst_end_owner_o = '{job: track_head.tag.job, gen: track_head.tag.gen};

  assign meta_rd_en_o = finish;
  assign meta_rd_job_o = track_head.tag.job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_error_q <= 1'b0;
      f_valid_q <= 1'b0;
      f_entry_q <= '0;
      f_write_error_q <= 1'b0;
      f_ones_q <= '0;
    end else begin
      if (track_pop) begin
        write_error_q <= track_head.last ? 1'b0 : write_error;
      end
      f_valid_q <= finish;
      if (finish) begin
        f_entry_q <= track_head;
        f_write_error_q <= write_error;
        f_ones_q <= ones_head;
      end
    end
  end

  // Sense result and log
  logic                   status_ok;
  logic                   length_ok;
  logic [LogBeatBits-1:0] log_beats;

  assign status_ok = (f_entry_q.status == CL_SENSE_OK);
  assign length_ok = (f_entry_q.beats == beat_count_t'(CL_SENSE_BEATS));

  // Log info: status, beats received (saturated) and role
  assign log_beats = (f_entry_q.beats > beat_count_t'(LogBeatsMax)) ? LogBeatBits'(LogBeatsMax)
                                                                    : LogBeatBits'(f_entry_q.beats);

  always_comb begin
    log_push = f_valid_q;
    log_push_data = '{
        info: {f_entry_q.status, log_beats, f_entry_q.tag.role},
        gen: f_entry_q.tag.gen,
        job: f_entry_q.tag.job,
        code: CL_LOG_AXI_WRITE
    };
    if (!f_entry_q.hit) begin
      log_push_data.code = CL_LOG_SENSE_TAG;
    end else if (!status_ok) begin
      log_push_data.code = CL_LOG_SENSE_FAIL;
    end else if (!length_ok) begin
      log_push_data.code = CL_LOG_SENSE_LENGTH;
    end else if (!f_write_error_q) begin
      log_push = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q  <= 1'b0;
      sense_error_q <= 1'b0;
    end else begin
      if (f_valid_q && f_entry_q.hit) begin
        done_valid_q <= 1'b1;
      end else if (done_ready_i) begin
        done_valid_q <= 1'b0;
      end
      sense_error_q <= f_valid_q && (!f_entry_q.hit || !status_ok || !length_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    if (f_valid_q && f_entry_q.hit) begin
      done_q.owner <= '{job: f_entry_q.tag.job, gen: f_entry_q.tag.gen};
      done_q.role <= f_entry_q.tag.role;
      done_q.slot <= f_entry_q.slot;
      done_q.ok <= status_ok && length_ok && !f_write_error_q;
      done_q.reason <= (!status_ok || !length_ok) ? CL_REASON_SENSE
                     : f_write_error_q ? CL_REASON_AXI : CL_REASON_NONE;
      done_q.entry <= meta_entry_i;
      done_q.offsets <= meta_offsets_i;
      done_q.disparity <= disparity(f_ones_q);
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign sense_error_o = sense_error_q;

  cl_fifo #(
      .T    (cl_log_t),
      .DEPTH(LogDepth)
  ) u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(log_push),
      .push_ready_o(log_push_ready),
      .push_data_i (log_push_data),
      .pop_valid_o (log_valid_o),
      .pop_ready_i (log_ready_i),
      .pop_data_o  (log_o),
      .count_o     (unused_log_count)
  );

  // verilog_format: off
  // Handshakes
  `CL_ASSERT_STABLE(cl_sense_ingest_wr_req_stable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `CL_ASSERT_STABLE(cl_sense_ingest_wr_data_stable, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `CL_ASSERT_STABLE(cl_sense_ingest_done_stable, done_valid_o, done_ready_i, done_o)
  `CL_ASSERT_STABLE(cl_sense_ingest_log_stable, log_valid_o, log_ready_i, log_o)
  `CL_ASSERT_KNOWN(cl_sense_ingest_stream_known, {sense_tvalid_i, sense_tready_o})
  `CL_ASSERT(cl_sense_ingest_stream_user_known,
             sense_tvalid_i |-> !$isunknown({sense_tlast_i, sense_tuser_i}))

  // Staging stays inside the slot
  `CL_ASSERT(cl_sense_ingest_burst_in_slot,
             open_burst |-> ((32'(packed_q) + 32'(burst_beats)) <= CL_CW_BEATS))
  `CL_ASSERT(cl_sense_ingest_burst_length, open_burst |-> (burst_beats != '0))

  // Write bookkeeping
  `CL_ASSERT(cl_sense_ingest_credit_no_overflow,
             request_fire |-> ((32'(credit_q) + 32'(wr_req_o.beats)) < (1 << CreditBits)))
  `CL_ASSERT(cl_sense_ingest_log_room, log_push |-> log_push_ready)
  `CL_ASSERT(cl_sense_ingest_done_empty, (f_valid_q && f_entry_q.hit) |-> !done_valid_q)

  // Taps
  `CL_ASSERT_STABLE(cl_sense_ingest_tap_stable, tap_valid_o, tap_take, tap_o)
  `CL_ASSERT_KNOWN(cl_sense_ingest_tap_known, {tap_valid_o, tap_ready_i, count_valid_i})
  `CL_ASSERT(cl_sense_ingest_tap_beat,
             (tap_valid_o && tap_o.data_valid) |-> (32'(tap_o.beat) < CL_SENSE_BEATS))
  `CL_ASSERT(cl_sense_ingest_tap_ok_last, (tap_valid_o && tap_o.ok) |-> tap_o.last)
  `CL_ASSERT(cl_sense_ingest_tap_ok_data,
             (tap_valid_o && tap_o.ok)
             |-> (tap_o.data_valid && (32'(tap_o.beat) == CL_SENSE_BEATS - 1)))

  // Ones counts: one for each last tap, due exactly CL_VREF_COUNT_LATENCY
  // cycles after it, for that sense and with its ok
  `CL_ASSERT(cl_sense_ingest_count_on_time, count_valid_i == expect_now.valid)
  `CL_ASSERT(cl_sense_ingest_count_sense,
             expect_now.valid
             |-> ((count_i.owner.job == expect_now.tag.job) && (count_i.owner.gen == expect_now.tag.gen)
                  && (count_i.role == expect_now.tag.role) && (count_i.ok == expect_now.ok)))
  `CL_ASSERT(cl_sense_ingest_count_range, count_valid_i |-> (32'(count_i.ones) <= CL_N))
  `CL_ASSERT(cl_sense_ingest_ones_room, expect_now.valid |-> ones_push_ready)
  `CL_ASSERT(cl_sense_ingest_ones_paired, ones_pop |-> ones_valid)
  `CL_ASSERT(cl_sense_ingest_ones_tracked, 32'(ones_count) <= 32'(track_count))
  // verilog_format: on

`ifndef CL_NO_ASSERT
  // Beats of taken write requests not yet sent. We count them from the write
  // client handshakes rather than read credit_q, because credit_q also gates
  // the data and so cannot check itself.
  logic [CreditBits-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + ((wr_req_valid_o && wr_req_ready_i) ? wr_req_o.beats : '0)
          - CreditBits'(wr_data_valid_o && wr_data_ready_i);
    end
  end

  `CL_ASSERT(cl_sense_ingest_credit_no_underflow,
             (wr_data_valid_o && wr_data_ready_i) |-> (owed_q != '0))

  // Bursts taken by the write client and not yet answered
  logic [CreditBits-1:0] unanswered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unanswered_q <= '0;
    end else begin
      unanswered_q <= unanswered_q + CreditBits'(request_fire)
          - CreditBits'(wr_resp_valid_i && wr_resp_ready_o);
    end
  end

  `CL_ASSERT(cl_sense_ingest_response_expected, wr_resp_valid_i |-> (unanswered_q != '0))
  `CL_ASSERT(cl_sense_ingest_responses_tracked, 32'(unanswered_q) <= 32'(track_count))

  // Beats staged for the current response, padding included
  logic [PackedBits-1:0] staged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
    end else if (fire && first) begin
      staged_q <= '0;
    end else if (data_push) begin
      staged_q <= staged_q + 1'b1;
    end
  end

  `CL_ASSERT(cl_sense_ingest_staged_in_slot, data_push |-> (32'(staged_q) < CL_CW_BEATS))
`endif

endmodule
