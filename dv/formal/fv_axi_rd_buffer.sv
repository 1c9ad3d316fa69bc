// Order, flags and no loss or duplication through cl_axi_rd_buffer
`include "fv_assert.svh"

module fv_axi_rd_buffer
  import cl_pkg::*;
(
    input logic       clk_i,
    input logic       restart_i,
    input logic       reserve_i,
    input logic [1:0] reserve_len_i,
    input logic       reserve_last_i,
    input logic       beat_valid_i,
    input logic [3:0] beat_data_i,
    input logic       beat_error_i,
    input logic       data_ready_i,
    input logic [3:0] pick_i
);

  localparam int unsigned Beats = 4;
  localparam int unsigned Records = 2;
  localparam int unsigned CountBits = 5;
  localparam int unsigned WaitLimit = 3;

  typedef logic [CountBits-1:0] count_t;

  logic       rst_ni;
  logic [3:0] pick_q;

  // A restart resets the block and the checks, with a new pick
  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(restart_i),
      .rst_no   (rst_ni)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) pick_q <= pick_i;
  end

  logic     [2:0] free;
  logic           record_space;
  logic           burst_error;
  logic           data_valid;
  cl_beat_t       data;
  logic           data_last;
  logic           data_error;

  // Bursts issued and not yet answered, with their lengths and last flags
  logic     [1:0] len_q        [4];
  logic     [3:0] final_q;
  logic     [1:0] issued_q;
  logic     [1:0] answered_q;
  logic     [1:0] beat_q;
  logic     [1:0] answer_len;
  logic           reserve;
  logic           beat;
  logic           beat_last;

  // The environment issues only what fits, and R beats follow the issue order
  assign reserve = reserve_i && (3'(reserve_len_i) < free) && record_space;
  assign answer_len = len_q[answered_q];
  assign beat = beat_valid_i && (issued_q != answered_q);
  assign beat_last = (beat_q == answer_len);

  cl_axi_rd_buffer #(
      .BEATS  (Beats),
      .RECORDS(Records)
  ) u_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .free_o        (free),
      .record_space_o(record_space),
      .reserve_i     (reserve),
      .reserve_len_i (4'(reserve_len_i)),
      .reserve_last_i(reserve_last_i),
      .beat_valid_i  (beat),
      .beat_data_i   (cl_beat_t'(beat_data_i)),
      .beat_error_i  (beat_error_i),
      .beat_last_i   (beat_last),
      .burst_error_o (burst_error),
      .data_valid_o  (data_valid),
      .data_ready_i  (data_ready_i),
      .data_o        (data),
      .data_last_o   (data_last),
      .data_error_o  (data_error)
  );

  // Numbered beats in and out, beats of complete bursts, and the beat
  // numbered pick with the flags it must carry out
  count_t       beats_in_q;
  count_t       beats_out_q;
  count_t       complete_q;
  logic         error_run_q;
  logic         seen_q;
  logic   [3:0] seen_data_q;
  logic         seen_done_q;
  logic         seen_error_q;
  logic         seen_last_q;
  logic   [1:0] seen_burst_q;
  logic   [1:0] seen_beat_q;
  logic   [2:0] wait_q;
  logic         pop;
  logic         pick_in;
  logic         pick_burst;

  assign pop = data_valid && data_ready_i;
  assign pick_in = beat && (beats_in_q == count_t'(pick_q));
  // The picked beat's burst is the one being answered until its last beat
  assign pick_burst = seen_q && !seen_done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issued_q <= '0;
      answered_q <= '0;
      beat_q <= '0;
      final_q <= '0;
      beats_in_q <= '0;
      beats_out_q <= '0;
      complete_q <= '0;
      error_run_q <= 1'b0;
      seen_q <= 1'b0;
      seen_data_q <= '0;
      seen_done_q <= 1'b0;
      seen_error_q <= 1'b0;
      seen_last_q <= 1'b0;
      seen_burst_q <= '0;
      seen_beat_q <= '0;
      wait_q <= '0;
    end else begin
      if (reserve) begin
        len_q[issued_q] <= reserve_len_i;
        final_q[issued_q] <= reserve_last_i;
        issued_q <= issued_q + 1'b1;
      end
      if (beat) begin
        if (beats_in_q != '1) beats_in_q <= beats_in_q + 1'b1;
        if (beat_last) begin
          answered_q <= answered_q + 1'b1;
          beat_q <= '0;
          error_run_q <= 1'b0;
          if (complete_q < count_t'(15)) complete_q <= beats_in_q + 1'b1;
        end else begin
          beat_q <= beat_q + 1'b1;
          error_run_q <= error_run_q || beat_error_i;
        end
      end
      if (pick_in) begin
        seen_q <= 1'b1;
        seen_data_q <= beat_data_i;
        seen_error_q <= beat_error_i;
        seen_last_q <= beat_last && final_q[answered_q];
        seen_burst_q <= answered_q;
        seen_beat_q <= beat_q;
      end
      if (beat && beat_last && (pick_in || pick_burst)) seen_done_q <= 1'b1;
      if (pop && (beats_out_q != '1)) beats_out_q <= beats_out_q + 1'b1;
      wait_q <= ((beats_out_q < complete_q) && !data_valid) ? wait_q + 1'b1 : '0;
    end
  end

  logic live;
  logic out_counted;
  logic out_complete;
  logic pick_match;
  logic error_match;
  logic burst_match;
  logic in_time;
  assign live = (beats_in_q < count_t'(15));
  assign out_counted = (beats_out_q <= beats_in_q);
  assign out_complete = !data_valid || (beats_out_q < complete_q);
  assign pick_match   = !(pop && (beats_out_q == count_t'(pick_q)))
      || (seen_done_q && (data[3:0] == seen_data_q) && (data_last == seen_last_q));
  assign error_match = !(pop && (beats_out_q == count_t'(pick_q))) || (data_error == seen_error_q);
  assign burst_match = !(beat && beat_last) || (burst_error == (error_run_q || beat_error_i));
  assign in_time = (wait_q < 3'(WaitLimit));

`ifdef FORMAL
  always_comb begin
    if (rst_ni && live) begin
      assert (out_counted);
      assert (out_complete);
      assert (pick_match);
      assert (error_match);
      assert (burst_match);
      assert (in_time);
    end
  end

  // Induction strengthening: the buffer's pointers, records, free count and
  // output queue against the beats and bursts counted here, and where the
  // picked beat is
  logic   [1:0] records;
  logic   [1:0] ready;
  logic   [1:0] drain;
  logic   [2:0] drain_size;
  logic   [2:0] next_size;
  count_t       reads;
  count_t       reserved;
  count_t       waiting;
  count_t       ahead;

  assign records = u_buffer.issue_ptr_q - u_buffer.drain_ptr_q;
  assign ready = u_buffer.response_ptr_q - u_buffer.drain_ptr_q;
  assign drain = u_buffer.drain_ptr_q;
  assign drain_size = 3'(len_q[drain]) + 3'd1;
  assign next_size = 3'(len_q[drain+1'b1]) + 3'd1;
  assign reads = beats_out_q + count_t'(u_buffer.u_out.count_q) + count_t'(u_buffer.in_flight_q);
  assign reserved = ((records != '0) ? count_t'(drain_size) : '0)
      + ((records == 2'd2) ? count_t'(next_size) : '0) - count_t'(u_buffer.drain_beat_q);
  assign waiting = ((ready != '0) ? count_t'(drain_size) : '0)
      + ((ready == 2'd2) ? count_t'(next_size) : '0) - count_t'(u_buffer.drain_beat_q);
  assign ahead = ((seen_burst_q == drain) ? '0 : count_t'(drain_size))
      + count_t'(seen_beat_q) - count_t'(u_buffer.drain_beat_q);

  always_comb begin
    if (rst_ni && live) begin
      assert (u_buffer.write_ptr_q == 3'(beats_in_q));
      assert (u_buffer.issue_ptr_q == issued_q);
      assert (u_buffer.response_ptr_q == answered_q);
      assert (u_buffer.response_beat_q == 4'(beat_q));
      assert (u_buffer.error_seen_q == error_run_q);
      assert ((records <= 2'd2) && (ready <= records));
      for (int k = 0; k < Records; k++) begin
        if (2'(k) < records) begin
          assert (u_buffer.record_len_q[1'(drain+2'(k))] == 4'(len_q[drain+2'(k)]));
          assert (u_buffer.record_last_q[1'(drain+2'(k))] == final_q[drain+2'(k)]);
        end
      end
      if (ready == '0)
        assert (u_buffer.drain_beat_q == '0);
        else assert (u_buffer.drain_beat_q <= 4'(len_q[drain]));
      if (ready == records)
        assert (beat_q == '0);
        else assert (beat_q <= len_q[answered_q]);
      assert (u_buffer.read_ptr_q == 3'(reads));
      assert (reads <= complete_q);
      assert (complete_q - reads == waiting);
      assert (beats_in_q - complete_q == count_t'(beat_q));
      assert (reserved <= count_t'(Beats));
      assert (beats_in_q - reads <= reserved);
      assert (u_buffer.free_q == 3'(int'(Beats) - int'(reserved)));
      assert (32'(u_buffer.u_out.count_q) + 32'(u_buffer.in_flight_q) <= 2);
      assert (u_buffer.u_out.write_ptr_q == u_buffer.u_out.read_ptr_q + 1'(u_buffer.u_out.count_q));
      assert (seen_q == (beats_in_q > count_t'(pick_q)));
      assert (seen_done_q == (complete_q > count_t'(pick_q)));
      if (seen_q && !seen_done_q) begin
        assert ((seen_burst_q == answered_q) && (seen_beat_q < beat_q));
        assert (count_t'(pick_q) == complete_q + count_t'(seen_beat_q));
      end
      if (seen_q && (count_t'(pick_q) >= reads)) begin
        assert (seen_beat_q <= len_q[seen_burst_q]);
        assert (seen_last_q == ((seen_beat_q == len_q[seen_burst_q]) && final_q[seen_burst_q]));
        assert (u_buffer.u_ram.g_flop.mem_q[2'(pick_q)][3:0] == seen_data_q);
        assert (u_buffer.beat_error_q[2'(pick_q)] == seen_error_q);
        assert ((seen_burst_q - drain) < records);
        assert (count_t'(pick_q) - reads == ahead);
      end
      if (seen_done_q && (count_t'(pick_q) >= reads)) assert ((seen_burst_q - drain) < ready);
      if (u_buffer.in_flight_q && (count_t'(pick_q) == reads - 1'b1)) begin
        assert (u_buffer.ram_rdata[3:0] == seen_data_q);
        assert (u_buffer.in_flight_error_q == seen_error_q);
        assert (u_buffer.in_flight_last_q == seen_last_q);
      end
      for (int k = 0; k < 2; k++) begin
        if ((2'(k) < u_buffer.u_out.count_q) && (count_t'(pick_q) == beats_out_q + count_t'(k))) begin
          assert (u_buffer.u_out.entries_q[1'(u_buffer.u_out.read_ptr_q + 1'(k))].data[3:0] == seen_data_q);
          assert (u_buffer.u_out.entries_q[1'(u_buffer.u_out.read_ptr_q + 1'(k))].error == seen_error_q);
          assert (u_buffer.u_out.entries_q[1'(u_buffer.u_out.read_ptr_q + 1'(k))].last == seen_last_q);
        end
      end
      if (wait_q != '0) assert (u_buffer.in_flight_q || data_valid || (beats_out_q >= complete_q));
    end
  end
`else
  `FV_ASSERT(fv_axi_rd_buffer_counted, live |-> out_counted)
  `FV_ASSERT(fv_axi_rd_buffer_complete, live |-> out_complete)
  `FV_ASSERT(fv_axi_rd_buffer_order, live |-> pick_match)
  `FV_ASSERT(fv_axi_rd_buffer_error_own_beat, live |-> error_match)
  `FV_ASSERT(fv_axi_rd_buffer_burst_error, burst_match)
  `FV_ASSERT(fv_axi_rd_buffer_in_time, live |-> in_time)
`endif

  wire unused_data;
  assign unused_data = ^data[CL_AXI_DATA_BITS-1:4];

endmodule
