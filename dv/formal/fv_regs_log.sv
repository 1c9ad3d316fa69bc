// Holding registers, pick order, and order and no loss through cl_regs_log
`include "fv_assert.svh"

module fv_regs_log
  import cl_pkg::*;
  import cl_reg_pkg::*;
#(
    parameter int unsigned SOURCES = 3
) (
    input logic                         clk_i,
    input logic                         restart_i,
    input logic                         live_i,
    input logic           [SOURCES-1:0] offer_i,
    input cl_log_t        [SOURCES-1:0] entry_i,
    input logic           [SOURCES-1:0] other_valid_flip_i,
    input cl_log_t        [SOURCES-1:0] other_entry_flip_i,
    input logic                         access_valid_i,
    input cl_reg_access_t               access_i,
    input logic           [SOURCES-1:0] pick_i
);

  localparam int unsigned Entries = CL_ERRLOG_ENTRIES;
  localparam int unsigned PtrBits = $clog2(Entries);
  localparam int unsigned CountBits = CL_ERRLOG_COUNT_BITS;
  localparam int unsigned SourceBits = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned WaitBits = $clog2(SOURCES + 1);

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [SourceBits-1:0] source_t;
  typedef logic [WaitBits-1:0] wait_t;

  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_HELD,
    TRACK_QUEUED,
    TRACK_OUT
  } track_e;

  function automatic source_t lowest(logic [SOURCES-1:0] bits);
    lowest = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (bits[s]) lowest = source_t'(s);
    end
  endfunction

  // First full register after the one taken last, by source number
  function automatic source_t next_after(logic [SOURCES-1:0] held, source_t last);
    int index;
    next_after = last;
    for (int step = SOURCES; step >= 1; step--) begin
      index = int'(last) + step;
      if (index >= SOURCES) index -= SOURCES;
      if (held[index]) next_after = source_t'(index);
    end
  endfunction

  logic rst_ni;
  logic live_q;
  logic live;

  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(restart_i),
      .rst_no   (rst_ni)
  );

  // The block goes live at will and stays live until the next reset, as in
  // cl_regs
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else if (live_i) begin
      live_q <= 1'b1;
    end
  end

  assign live = rst_ni && (live_q || live_i);

  // Sources hold valid and the entry until ready
  logic    [SOURCES-1:0] stalled_q;
  cl_log_t [SOURCES-1:0] stalled_entry_q;
  logic    [SOURCES-1:0] log_valid;
  cl_log_t [SOURCES-1:0] log_entry;
  logic    [SOURCES-1:0] log_ready;
  logic    [SOURCES-1:0] accept;

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    assign log_valid[s] = stalled_q[s] || offer_i[s];
    assign log_entry[s] = stalled_q[s] ? stalled_entry_q[s] : entry_i[s];

    always_ff @(posedge clk_i) begin
      if (log_valid[s] && !log_ready[s]) stalled_entry_q[s] <= log_entry[s];
    end
  end

  assign accept = log_valid & log_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stalled_q <= '0;
    end else begin
      stalled_q <= log_valid & ~log_ready;
    end
  end

  logic         access_done;
  cl_reg_data_t access_rdata;
  logic         log_pending;

  cl_regs_log #(
      .SOURCES(SOURCES)
  ) u_log (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .live_i        (live),
      .access_valid_i(access_valid_i),
      .access_i      (access_i),
      .access_done_o (access_done),
      .access_rdata_o(access_rdata),
      .log_valid_i   (log_valid),
      .log_ready_o   (log_ready),
      .log_i         (log_entry),
      .log_pending_o (log_pending)
  );

  // A second copy with the same live and register inputs, and valid bits and
  // entries of its own. While both copies have taken the same entries they
  // hold the same state, so a ready that differs between them can only come
  // from the valid bits or entries of that cycle.
  logic         [SOURCES-1:0] other_valid;
  cl_log_t      [SOURCES-1:0] other_entry;
  logic         [SOURCES-1:0] other_ready;
  logic         [SOURCES-1:0] other_accept;
  logic                       other_done;
  cl_reg_data_t               other_rdata;
  logic                       other_pending;
  logic                       same_transfers;
  logic                       matched_q;

  assign other_valid = log_valid ^ other_valid_flip_i;
  assign other_entry = log_entry ^ other_entry_flip_i;

  cl_regs_log #(
      .SOURCES(SOURCES)
  ) u_other (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .live_i        (live),
      .access_valid_i(access_valid_i),
      .access_i      (access_i),
      .access_done_o (other_done),
      .access_rdata_o(other_rdata),
      .log_valid_i   (other_valid),
      .log_ready_o   (other_ready),
      .log_i         (other_entry),
      .log_pending_o (other_pending)
  );

  assign other_accept = other_valid & other_ready;

  always_comb begin
    same_transfers = (other_accept == accept);
    for (int s = 0; s < SOURCES; s++) begin
      if (accept[s] && (other_entry[s] != log_entry[s])) same_transfers = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      matched_q <= 1'b1;
    end else begin
      matched_q <= matched_q && same_transfers;
    end
  end

  // Register accesses
  cl_reg_addr_t word_addr;
  logic         read_count;
  logic         read_data;
  logic         clear;

  assign word_addr = {access_i.addr[CL_REG_ADDR_BITS-1:2], 2'b00};
  assign read_count = access_valid_i && !access_i.write && (word_addr == CL_REG_ERRLOG_COUNT);
  assign read_data = access_valid_i && !access_i.write && (word_addr == CL_REG_ERRLOG_DATA);
  assign clear = access_valid_i && access_i.write && access_i.full_word
      && (word_addr == CL_REG_ERRLOG_COUNT) && access_i.wdata[CL_ERRLOG_OVERFLOW_BIT];

  // Shadow of the holding registers and the FIFO. A full register whose
  // ready is up is the one taken into the log in that cycle, so the take is
  // seen at the ports.
  logic         [SOURCES-1:0] pending_q;
  logic         [SOURCES-1:0] take;
  logic                       taken;
  source_t                    take_index;
  count_t                     occupancy_q;
  logic                       overflow_q;
  logic                       pop;
  logic                       full;
  logic                       push;
  logic                       drop;
  wait_t        [SOURCES-1:0] wait_q;
  logic                       last_valid_q;
  source_t                    last_q;
  logic                       access_q;
  logic                       read_count_q;
  logic                       read_data_q;
  logic                       popped_q;
  cl_reg_data_t               count_word_q;
  logic                       after_reset_q;

  assign take = pending_q & log_ready;
  assign taken = (take != '0);
  assign take_index = lowest(take);
  assign pop = read_data && (occupancy_q != '0);
  assign full = (occupancy_q == count_t'(Entries)) && !pop;
  assign push = taken && !full;
  assign drop = taken && full;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      occupancy_q <= '0;
      overflow_q <= 1'b0;
      wait_q <= '0;
      last_valid_q <= 1'b0;
      last_q <= '0;
      access_q <= 1'b0;
      read_count_q <= 1'b0;
      read_data_q <= 1'b0;
      popped_q <= 1'b0;
      count_word_q <= '0;
      after_reset_q <= 1'b1;
    end else begin
      pending_q   <= accept | (pending_q & ~take);
      occupancy_q <= occupancy_q + count_t'(push) - count_t'(pop);
      overflow_q  <= drop || (overflow_q && !clear);
      for (int s = 0; s < SOURCES; s++) begin
        wait_q[s] <= (pending_q[s] && !take[s]) ? wait_q[s] + 1'b1 : '0;
      end
      if (taken) begin
        last_valid_q <= 1'b1;
        last_q <= take_index;
      end
      access_q <= access_valid_i;
      read_count_q <= read_count;
      read_data_q <= read_data;
      popped_q <= pop;
      count_word_q <= '0;
      count_word_q[CountBits-1:0] <= occupancy_q;
      count_word_q[CL_ERRLOG_OVERFLOW_BIT] <= overflow_q;
      after_reset_q <= 1'b0;
    end
  end

  // One entry followed from its handshake, picked by a free input: held,
  // then in the FIFO with ahead_q entries before it, then read out
  track_e                track_q;
  source_t               track_source_q;
  cl_log_t               tracked_entry_q;
  count_t                ahead_q;
  logic    [SOURCES-1:0] pick_accept;
  logic                  tracked_out;

  assign pick_accept = accept & pick_i;
  assign tracked_out = (track_q == TRACK_OUT);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_q <= TRACK_IDLE;
      track_source_q <= '0;
      tracked_entry_q <= '0;
      ahead_q <= '0;
    end else begin
      unique case (track_q)
        TRACK_IDLE: begin
          if (pick_accept != '0) begin
            track_q <= TRACK_HELD;
            track_source_q <= lowest(pick_accept);
            tracked_entry_q <= log_entry[lowest(pick_accept)];
          end
        end
        TRACK_HELD: begin
          if (take[track_source_q]) begin
            track_q <= push ? TRACK_QUEUED : TRACK_IDLE;
            ahead_q <= occupancy_q - count_t'(pop);
          end
        end
        TRACK_QUEUED: begin
          if (pop) begin
            if (ahead_q == '0) track_q <= TRACK_OUT;
            ahead_q <= ahead_q - 1'b1;
          end
        end
        default: track_q <= TRACK_IDLE;
      endcase
    end
  end

  // Properties
  logic ready_from_state;
  logic ready_rule;
  logic quiet_before_live;
  logic one_take;
  logic pick_order;
  logic turn_in_time;
  logic done_follows;
  logic count_read;
  logic data_read;
  logic pending_flag;
  logic tracked_read;
  logic reset_empty;

  assign ready_from_state = !matched_q || (other_ready == log_ready);
  assign ready_rule = ((log_ready & ~pending_q) == (live ? ~pending_q : '0));
  assign quiet_before_live = live || ((log_ready == '0) && (other_ready == '0));
  assign one_take = ((take & (take - 1'b1)) == '0) && ((pending_q == '0) || taken);
  assign pick_order = !last_valid_q || !taken || (take_index == next_after(pending_q, last_q));
  assign done_follows = (access_done == access_q);
  assign count_read = !read_count_q || (access_rdata == count_word_q);
  assign data_read = !read_data_q || (popped_q ? access_rdata[CL_ERRLOG_VALID_BIT]
      : (access_rdata == '0));
  assign pending_flag = (log_pending == (occupancy_q != '0));
  assign tracked_read = !tracked_out || (access_rdata == cl_reg_data_t'({1'b1, tracked_entry_q}));
  assign reset_empty = !after_reset_q
      || (!log_pending && !access_done && (log_ready == {SOURCES{live}}));

  always_comb begin
    turn_in_time = 1'b1;
    for (int s = 0; s < SOURCES; s++) begin
      if (pending_q[s] && (int'(wait_q[s]) >= SOURCES)) turn_in_time = 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (ready_from_state);
      assert (ready_rule);
      assert (quiet_before_live);
      assert (one_take);
      assert (pick_order);
      assert (turn_in_time);
      assert (done_follows);
      assert (count_read);
      assert (data_read);
      assert (pending_flag);
      assert (tracked_read);
      assert (reset_empty);
    end
  end

  // Induction lemmas: the block's state against the shadow, the tracked
  // entry in its holding register or at its place in the RAM, the pick
  // pointer against the source taken last, and the copy's state while it
  // matches
  ptr_t place;
  int   distance[SOURCES];

  assign place = u_log.read_ptr_q + ptr_t'(ahead_q);

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      distance[s] = last_valid_q ? s - int'(last_q) - 1 : s;
      if (distance[s] < 0) distance[s] += SOURCES;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (u_log.held_q == pending_q);
      assert ((pending_q == '0) || live_q);
      assert (u_log.count_q == occupancy_q);
      assert (occupancy_q <= count_t'(Entries));
      assert (u_log.write_ptr_q == u_log.read_ptr_q + ptr_t'(occupancy_q));
      assert (u_log.overflow_q == overflow_q);
      assert (u_log.popped_q == popped_q);
      assert (!u_log.u_arb.held_q);
      assert (int'(last_q) < SOURCES);
      assert (int'(track_source_q) < SOURCES);
      assert (u_log.u_arb.above_q
          == (last_valid_q ? ~((SOURCES'(1) << last_q) | ((SOURCES'(1) << last_q) - 1'b1)) : '0));
      for (int s = 0; s < SOURCES; s++) begin
        assert (pending_q[s] || (wait_q[s] == '0));
        assert (!pending_q[s] || (int'(wait_q[s]) + distance[s] < SOURCES));
      end
      if (track_q == TRACK_HELD) begin
        assert (pending_q[track_source_q]);
        assert (u_log.held_entry_q[track_source_q] == tracked_entry_q);
      end
      if (track_q == TRACK_QUEUED) begin
        assert (ahead_q < occupancy_q);
        assert (u_log.u_ram.g_flop.mem_q[place] == tracked_entry_q);
      end
      if (tracked_out) begin
        assert (popped_q);
        assert (u_log.ram_rdata == tracked_entry_q);
      end
      if (matched_q) begin
        assert (u_other.held_q == u_log.held_q);
        assert (u_other.u_arb.above_q == u_log.u_arb.above_q);
        assert (u_other.u_arb.held_q == u_log.u_arb.held_q);
      end
    end
  end
`else
  `FV_ASSERT(fv_regs_log_ready_from_state, ready_from_state)
  `FV_ASSERT(fv_regs_log_ready_rule, ready_rule)
  `FV_ASSERT(fv_regs_log_quiet_before_live, quiet_before_live)
  `FV_ASSERT(fv_regs_log_one_take, one_take)
  `FV_ASSERT(fv_regs_log_pick_order, pick_order)
  `FV_ASSERT(fv_regs_log_turn_in_time, turn_in_time)
  `FV_ASSERT(fv_regs_log_done, done_follows)
  `FV_ASSERT(fv_regs_log_count_read, count_read)
  `FV_ASSERT(fv_regs_log_data_read, data_read)
  `FV_ASSERT(fv_regs_log_pending, pending_flag)
  `FV_ASSERT(fv_regs_log_tracked_read, tracked_read)
  `FV_ASSERT(fv_regs_log_reset_empty, reset_empty)
`endif

  wire unused_other;
  assign unused_other = other_done ^ (^other_rdata) ^ other_pending;

endmodule
