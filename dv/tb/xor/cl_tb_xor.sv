// Unit testbench of cl_xor
`timescale 1ns / 100ps

module cl_tb_xor;

  import cl_pkg::*;
  import cl_code_pkg::*;

  localparam int unsigned Columns = CL_COLUMNS;
  localparam longint unsigned CycleLimit = 2_000_000;
  localparam int unsigned Wait = 20_000;
  localparam realtime ClockPeriod = 2.6;

  typedef bit [CL_Z-1:0] column_t;
  typedef bit [Columns-1:0][CL_Z-1:0] codeword_t;
  typedef bit [9:0] key_t;

  // Clock, reset and checks
  `include "cl_tb_clock.svh"
  `include "cl_tb_check.svh"

  // Seeded generator (xorshift64)
  longint unsigned rng_state;

  function automatic int unsigned random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned below(int unsigned n);
    return random32() % n;
  endfunction

  function automatic column_t random_column();
    column_t value;
    for (int unsigned w = 0; w < CL_Z / 32; w++) value[w*32+:32] = random32();
    return value;
  endfunction

  // Design under test
  logic           cmd_valid;
  logic           cmd_ready;
  cl_xor_cmd_t    cmd;
  logic           evt_valid;
  logic           evt_ready;
  cl_xor_evt_t    evt;
  logic           beat_valid;
  logic           beat_ready;
  cl_xor_beat_t   beat;
  logic           rebuild_valid;
  logic           rebuild_ready;
  cl_dec_head_t   rebuild_head;
  cl_dec_beat_t   rebuild_beat;
  logic           rebuild_error;
  logic           rd_req_valid;
  logic           rd_req_ready;
  cl_axi_req_t    rd_req;
  logic           rd_data_valid;
  logic           rd_data_ready;
  cl_beat_t       rd_data;
  logic           rd_data_last;
  logic           rd_data_error;
  cl_abort_t      abort;
  logic           abort_ack;
  cl_inject_t     inject;
  logic           inject_done;
  cl_mem_events_t mem_corrected;
  cl_mem_events_t mem_uncorrected;

  cl_xor u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .xor_cmd_valid_i  (cmd_valid),
      .xor_cmd_ready_o  (cmd_ready),
      .xor_cmd_i        (cmd),
      .xor_evt_valid_o  (evt_valid),
      .xor_evt_ready_i  (evt_ready),
      .xor_evt_o        (evt),
      .xor_beat_valid_i (beat_valid),
      .xor_beat_ready_o (beat_ready),
      .xor_beat_i       (beat),
      .rebuild_valid_o  (rebuild_valid),
      .rebuild_ready_i  (rebuild_ready),
      .rebuild_head_o   (rebuild_head),
      .rebuild_beat_o   (rebuild_beat),
      .rebuild_error_o  (rebuild_error),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_data_valid_i  (rd_data_valid),
      .rd_data_ready_o  (rd_data_ready),
      .rd_data_i        (rd_data),
      .rd_data_last_i   (rd_data_last),
      .rd_data_error_i  (rd_data_error),
      .abort_i          (abort),
      .abort_ack_o      (abort_ack),
      .inject_i         (inject),
      .inject_done_o    (inject_done),
      .mem_corrected_o  (mem_corrected),
      .mem_uncorrected_o(mem_uncorrected)
  );

  // Back-pressure of the bench's receivers, in percent of cycles ready
  int unsigned evt_ready_pct;
  int unsigned rebuild_ready_pct;
  int unsigned rd_req_ready_pct;
  int unsigned beat_gap_pct;
  int unsigned list_gap_pct;

  // Scheduler side: events wait in a two-entry input queue, as in cl_sched.
  // In the lane tests a lane takes a member record only while fewer than
  // seven of its members are out, unless it has failed, and the record at
  // the head of the queue holds back every event behind it.
  localparam int unsigned SchedDepth = 2;
  localparam int unsigned LanePositions = 7;
  cl_xor_evt_t sched_q[$];
  int unsigned lane_taken[key_t];
  int unsigned lane_done[key_t];
  bit lane_failed[key_t];

  function automatic bit lane_refuses(cl_xor_evt_t head);
    if (head.kind != CL_XOR_EVT_MEMBER || !lane_taken.exists(head.owner)) return 1'b0;
    return !lane_failed[head.owner]
        && (lane_taken[head.owner] - lane_done[head.owner] >= LanePositions);
  endfunction

  always @(negedge clk) begin
    evt_ready <= (below(100) < evt_ready_pct) && (sched_q.size() < SchedDepth);
    rebuild_ready <= (below(100) < rebuild_ready_pct);
    rd_req_ready <= (below(100) < rd_req_ready_pct);
  end

  // Stripe lists in memory: one 256-bit word per 32-byte record, and the
  // record addresses whose read returns SLVERR. The read buffer hands each
  // beat over with its own error flag, so only those records come back
  // flagged.
  bit [255:0] list_mem[int unsigned];
  bit list_bad[int unsigned];

  // Read client: requests queue up, and each returns after a random delay
  cl_axi_req_t read_q[$];
  int unsigned read_requests;

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) begin
      read_q.push_back(rd_req);
      read_requests++;
      check(rd_req.addr[4:0] == 0, "list request aligned");
      check(rd_req.beats >= 1 && rd_req.beats <= 16, $sformatf(
            "list burst of %0d beats", rd_req.beats));
      check((rd_req.addr % 4096) + rd_req.beats * 32 <= 4096, $sformatf(
            "list burst at %h of %0d beats crosses 4 KB", rd_req.addr, rd_req.beats));
    end
  end

  initial begin
    rd_data_valid = 1'b0;
    rd_data = '0;
    rd_data_last = 1'b0;
    rd_data_error = 1'b0;
    forever begin
      cl_axi_req_t request;
      @(negedge clk);
      if (read_q.size() == 0) continue;
      request = read_q.pop_front();
      repeat (below(12)) @(negedge clk);
      for (int unsigned b = 0; b < request.beats; b++) begin
        int unsigned index;
        index = (request.addr >> 5) + b;
        while (below(100) < list_gap_pct) @(negedge clk);
        rd_data_valid = 1'b1;
        rd_data = list_mem.exists(index) ? list_mem[index] : {8{32'hdead_beef}};
        rd_data_last = (b == request.beats - 1);
        rd_data_error = list_bad.exists(index);
        #0.5;
        check(rd_data_ready, $sformatf("list beat at %h taken when shown", index * 32));
        @(negedge clk);
        rd_data_valid = 1'b0;
      end
    end
  end

  // Events in the order the scheduler takes them, and the cycles of the
  // first and last event of each owner on the port
  cl_xor_evt_t event_q[$];
  bit aborted[key_t];
  int unsigned events_sent[key_t];
  longint unsigned event_first_cycle[key_t];
  longint unsigned event_last_cycle[key_t];

  function automatic int unsigned event_count(key_t owner);
    int unsigned count;
    count = 0;
    foreach (event_q[i]) if (event_q[i].owner == owner) count++;
    return count;
  endfunction

  function automatic cl_xor_evt_t event_pop(key_t owner);
    cl_xor_evt_t found;
    found = '0;
    foreach (event_q[i]) begin
      if (event_q[i].owner == owner) begin
        found = event_q[i];
        event_q.delete(i);
        break;
      end
    end
    return found;
  endfunction

  always @(posedge clk) begin
    if (rst_n && sched_q.size() != 0 && !lane_refuses(sched_q[0])) begin
      if (sched_q[0].kind == CL_XOR_EVT_MEMBER && lane_taken.exists(sched_q[0].owner)) begin
        lane_taken[sched_q[0].owner]++;
      end
      event_q.push_back(sched_q.pop_front());
    end
    if (rst_n && evt_valid && evt_ready) begin
      sched_q.push_back(evt);
      if (!events_sent.exists(evt.owner)) begin
        events_sent[evt.owner] = 0;
        event_first_cycle[evt.owner] = cycle;
      end
      events_sent[evt.owner]++;
      event_last_cycle[evt.owner] = cycle;
      if ($test$plusargs("trace"))
        $display("[%0d] event %h kind %0d member %0d", cycle, evt.owner, evt.kind, evt.member);
      check(!aborted.exists(evt.owner), $sformatf("event for %h after its abort ack", evt.owner));
    end
  end

  // Rebuilt codewords, the last of each owner, with the columns marked as
  // read uncorrectable. Only an owner listed in marks_allowed may see a mark.
  codeword_t rebuilt_data[key_t];
  bit [Columns-1:0] rebuilt_marks[key_t];
  int unsigned rebuilt_count[key_t];
  bit marks_allowed[key_t];
  codeword_t rebuild_now;
  bit [Columns-1:0] rebuild_marks_now;
  cl_dec_head_t rebuild_head_first;
  int unsigned rebuild_column;
  longint unsigned rebuild_start_cycle;
  longint unsigned rebuild_cycles;

  initial rebuild_column = 0;

  always @(posedge clk) begin
    if (rst_n && rebuild_valid && rebuild_ready) begin
      if (rebuild_column == 0) begin
        rebuild_head_first  = rebuild_head;
        rebuild_start_cycle = cycle;
        check(
            rebuild_head.ctx.step == CL_STEP_XOR && rebuild_head.ctx.deliver
              && !rebuild_head.ctx.xor_member && rebuild_head.converged && !rebuild_head.mem_error
              && rebuild_head.mem == CL_MEM_XOR && rebuild_head.bank == 0
              && rebuild_head.iterations == 0 && rebuild_head.zero_count == 0,
            "rebuild head fields");
        rebuild_marks_now = '0;
        check(!aborted.exists(rebuild_head.ctx.owner), "rebuild of an aborted job");
      end
      check(rebuild_head == rebuild_head_first, "rebuild head constant over the codeword");
      check(rebuild_beat.column == rebuild_column, "rebuild column order");
      check(rebuild_beat.last == (rebuild_column == Columns - 1), "rebuild last beat");
      check(rebuild_beat.channel == rebuild_beat.hard, "rebuild channel equals hard");
      rebuild_now[rebuild_column] = rebuild_beat.hard;
      if (rebuild_error) begin
        rebuild_marks_now[rebuild_column] = 1'b1;
        check(marks_allowed.exists(rebuild_head_first.ctx.owner), $sformatf(
              "error mark on rebuild column %0d", rebuild_column));
      end
      if (rebuild_beat.last) begin
        rebuilt_data[rebuild_head_first.ctx.owner]  = rebuild_now;
        rebuilt_marks[rebuild_head_first.ctx.owner] = rebuild_marks_now;
        if ($test$plusargs("trace"))
          $display("[%0d] rebuilt %h", cycle, rebuild_head_first.ctx.owner);
        if (rebuilt_count.exists(rebuild_head_first.ctx.owner)) begin
          rebuilt_count[rebuild_head_first.ctx.owner]++;
        end else begin
          rebuilt_count[rebuild_head_first.ctx.owner] = 1;
        end
        rebuild_cycles = cycle - rebuild_start_cycle + 1;
        rebuild_column = 0;
      end else begin
        rebuild_column++;
      end
    end
  end

  // Abort acknowledges, memory events and injection
  int unsigned acks;
  int unsigned corrected_count;
  int unsigned uncorrected_count;
  int unsigned inject_count;

  always @(posedge clk) begin
    if (rst_n) begin
      if (abort_ack) acks++;
      if (mem_corrected[CL_MEM_XOR][0]) corrected_count++;
      if (mem_uncorrected[CL_MEM_XOR][0]) uncorrected_count++;
      check((mem_corrected & ~(cl_mem_events_t'(1) << (2 * CL_MEM_XOR))) == '0,
            "corrected events of other memories");
      check((mem_uncorrected & ~(cl_mem_events_t'(1) << (2 * CL_MEM_XOR))) == '0,
            "uncorrected events of other memories");
      if (inject_done) begin
        check(inject.armed && inject.mem == CL_MEM_XOR, "inject done while not armed for XOR");
        inject_count++;
        inject.armed <= 1'b0;
      end
    end
  end

  // Drivers
  task automatic send_cmd(cl_xor_cmd_e kind, key_t owner, int unsigned list_addr,
                          int unsigned members, bit even, int unsigned out_addr);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = '0;
    cmd.kind = kind;
    cmd.owner = owner;
    cmd.list_addr = list_addr;
    cmd.members = 5'(members);
    cmd.even = even;
    cmd.out_addr = out_addr;
    #0.5;
    while (!cmd_ready) begin
      @(negedge clk);
      #0.5;
    end
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  // One member column by column; error_column stops it with an error beat
  int unsigned beat_stalls;
  int unsigned beats_sent;
  event last_column_sent;

  task automatic send_member(key_t owner, codeword_t data, int error_column = -1);
    for (int unsigned c = 0; c < Columns; c++) begin
      bit error;
      error = (error_column == int'(c));
      while (below(100) < beat_gap_pct) @(negedge clk);
      beat_valid  = 1'b1;
      beat.owner  = owner;
      beat.column = 7'(c);
      beat.error  = error;
      beat.last   = error || (c == Columns - 1);
      beat.data   = error ? ~data[c] : data[c];
      if (c == Columns - 1)->last_column_sent;
      #0.5;
      while (!beat_ready) begin
        beat_stalls++;
        @(negedge clk);
        #0.5;
      end
      beats_sent++;
      @(negedge clk);
      beat_valid = 1'b0;
      if (error) break;
    end
  endtask

  task automatic send_abort(key_t owner);
    int unsigned acks_before;
    int unsigned waited;
    acks_before = acks;
    @(negedge clk);
    abort.valid = 1'b1;
    abort.owner = owner;
    @(negedge clk);
    abort.valid = 1'b0;
    waited = 0;
    while (acks == acks_before && waited < Wait) begin
      @(negedge clk);
      waited++;
    end
    check(acks == acks_before + 1, $sformatf("one abort ack for %h", owner));
    aborted[owner] = 1'b1;
    repeat (30) @(negedge clk);
    check(acks == acks_before + 1, $sformatf("no second abort ack for %h", owner));
  endtask

  // Stripe list of random members; returns the records written
  task automatic write_list(int unsigned list_addr, int unsigned members,
                            output bit [255:0] records[$]);
    records = {};
    for (int unsigned m = 0; m < members; m++) begin
      bit [255:0] record;
      for (int unsigned w = 0; w < 8; w++) record[w*32+:32] = random32();
      list_mem[(list_addr>>5)+m] = record;
      records.push_back(record);
    end
  endtask

  task automatic wait_events(key_t owner, int unsigned count);
    int unsigned waited;
    waited = 0;
    while (event_count(
        owner
    ) < count && waited < Wait) begin
      @(negedge clk);
      waited++;
    end
    check(event_count(owner) >= count, $sformatf("%0d events for %h", count, owner));
  endtask

  task automatic check_members(key_t owner, bit [255:0] records[$]);
    wait_events(owner, records.size());
    for (int unsigned m = 0; m < records.size(); m++) begin
      cl_xor_evt_t e;
      if (event_count(owner) == 0) break;
      e = event_pop(owner);
      check(
          e.kind == CL_XOR_EVT_MEMBER && e.member == m && e.last == (m == records.size() - 1)
            && e.die == records[m][5:0] && e.page_type == cl_page_type_e'(records[m][7:6])
            && e.codeword == records[m][9:8] && e.block == records[m][47:32]
            && e.page == records[m][59:48],
          $sformatf("member event %0d of %h", m, owner));
    end
  endtask

  function automatic int unsigned rebuilds(key_t owner);
    return rebuilt_count.exists(owner) ? rebuilt_count[owner] : 0;
  endfunction

  task automatic wait_rebuild(key_t owner, output codeword_t result, output bit found);
    int unsigned waited;
    waited = 0;
    while (rebuilds(
        owner
    ) == 0 && waited < Wait) begin
      @(negedge clk);
      waited++;
    end
    found = (rebuilds(owner) != 0);
    if (found) begin
      result = rebuilt_data[owner];
      rebuilt_count[owner]--;
    end
  endtask

  function automatic codeword_t random_codeword();
    codeword_t value;
    for (int unsigned c = 0; c < Columns; c++) value[c] = random_column();
    return value;
  endfunction

  function automatic void add_to(ref codeword_t sum, input codeword_t value, input int columns);
    for (int c = 0; c < columns; c++) sum[c] ^= value[c];
  endfunction

  // A whole stripe: START, member events, members, REBUILD and the check of
  // the rebuilt codeword against the XOR of the members and K
  task automatic run_stripe(key_t owner, int unsigned members, int unsigned list_addr, string name);
    bit [255:0] records[$];
    codeword_t expected;
    codeword_t result;
    bit found;
    bit even;
    even = (members % 2 == 0);
    write_list(list_addr, members, records);
    send_cmd(CL_XOR_START, owner, list_addr, members, 1'b0, 32'h1000_0000 + owner);
    check_members(owner, records);
    for (int c = 0; c < Columns; c++) expected[c] = even ? CL_XOR_K[c] : '0;
    for (int unsigned m = 0; m < members; m++) begin
      codeword_t data;
      data = random_codeword();
      add_to(expected, data, Columns);
      send_member(owner, data);
    end
    send_cmd(CL_XOR_REBUILD, owner, 0, 0, even, 0);
    wait_rebuild(owner, result, found);
    check(found, $sformatf("%s: rebuilt codeword", name));
    if (found) begin
      int unsigned wrong;
      wrong = 0;
      for (int c = 0; c < Columns; c++) if (result[c] != expected[c]) wrong++;
      check(wrong == 0, $sformatf("%s: rebuilt codeword, %0d columns wrong", name, wrong));
      check(rebuild_head_first.ctx.out_addr == 32'h1000_0000 + owner, $sformatf("%s: out_addr", name
            ));
    end
    check(event_count(owner) == 0, $sformatf("%s: no extra events", name));
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Tests
  task automatic test_small();
    run_stripe(10'h041, 2, 32'h0002_0000, "two members, K added");
    run_stripe(10'h052, 3, 32'h0002_1000, "three members");
    run_stripe(10'h063, 1, 32'h0002_2000, "one member");
  endtask

  // 31 records from 4 KB - 5 x 32, so the list crosses a 4 KB boundary
  task automatic test_31();
    int unsigned acks_before;
    acks_before = read_requests;
    run_stripe(10'h074, 31, 32'h0003_1000 - 5 * 32, "31 members across 4 KB");
    check(read_requests - acks_before == 3, $sformatf(
          "31 records in %0d requests", read_requests - acks_before));
    run_stripe(10'h085, 30, 32'h0003_4000, "30 members, K added");
  endtask

  task automatic test_full_rate();
    longint unsigned start;
    int unsigned stalls;
    evt_ready_pct = 100;
    rebuild_ready_pct = 100;
    beat_gap_pct = 0;
    stalls = beat_stalls;
    start = cycle;
    run_stripe(10'h096, 4, 32'h0004_0000, "full rate");
    check(beat_stalls == stalls, $sformatf(
          "member columns at one per cycle, %0d stalls", beat_stalls - stalls));
    check(rebuild_cycles == Columns, $sformatf("rebuild stream in %0d cycles", rebuild_cycles));
    $display("full rate: %0d member stalls, rebuild stream %0d cycles, stripe of 4 in %0d cycles",
             beat_stalls - stalls, rebuild_cycles, cycle - start);
    evt_ready_pct = 70;
    rebuild_ready_pct = 70;
    beat_gap_pct = 20;
  endtask

  // A 16-record burst back to back while events are taken every cycle
  task automatic test_list_rate();
    longint unsigned span;
    evt_ready_pct = 100;
    rd_req_ready_pct = 100;
    list_gap_pct = 0;
    run_stripe(10'h0a7, 16, 32'h0004_1000, "list at full rate");
    span = event_last_cycle[10'h0a7] - event_first_cycle[10'h0a7] + 1;
    check(events_sent[10'h0a7] == 16 && span == 16, $sformatf(
          "list records at one per cycle, %0d events in %0d cycles", events_sent[10'h0a7], span));
    $display("list rate: a burst of 16 records sent in %0d cycles", span);
    evt_ready_pct = 70;
    rd_req_ready_pct = 80;
    list_gap_pct = 20;
  endtask

  // A list with SLVERR on record bad: the members before it are listed, those
  // of the failing burst too, and then one LIST_ERROR names that record
  task automatic list_error_stripe(key_t owner, int unsigned list_addr, int unsigned members,
                                   int unsigned bad, string name);
    bit [255:0] records[$];
    cl_xor_evt_t e;
    write_list(list_addr, members, records);
    list_bad[(list_addr>>5)+bad] = 1'b1;
    send_cmd(CL_XOR_START, owner, list_addr, members, 1'b0, 0);
    wait_events(owner, bad + 1);
    idle(200);
    check(event_count(owner) == bad + 1, $sformatf(
          "%s: %0d events, %0d members and one error", name, event_count(owner), bad));
    for (int unsigned m = 0; m < bad && event_count(owner) > 0; m++) begin
      e = event_pop(owner);
      check(
          e.kind == CL_XOR_EVT_MEMBER && e.member == m && !e.last
            && e.block == records[m][47:32] && e.page == records[m][59:48],
          $sformatf("%s: member %0d", name, m));
    end
    if (event_count(owner) > 0) begin
      e = event_pop(owner);
      check(e.kind == CL_XOR_EVT_LIST_ERROR && e.member == bad, $sformatf(
            "%s: LIST_ERROR for member %0d, got kind %0d member %0d", name, bad, e.kind, e.member));
    end
    send_cmd(CL_XOR_RELEASE, owner, 0, 0, 1'b0, 0);
  endtask

  task automatic test_list_error();
    // One burst of 8 records with the error on beat 5
    list_error_stripe(10'h0a7, 32'h0005_0000, 8, 5, "list error in one burst");
    // Bursts of 16 and 4 records with the error on the second burst's beat 1
    list_error_stripe(10'h0a8, 32'h0005_1000, 20, 17, "list error in the second burst");
    // Error on the first record
    list_error_stripe(10'h0a9, 32'h0005_3000, 4, 0, "list error on the first record");
    run_stripe(10'h0b8, 5, 32'h0005_2000, "after a list error");
  endtask

  // Member read out with an error beat at column 40: its first 40 columns
  // are in the accumulator, the rest is not
  task automatic test_member_error();
    bit [255:0] records[$];
    codeword_t expected;
    codeword_t result;
    codeword_t data;
    bit found;
    key_t owner;
    owner = 10'h0c9;
    write_list(32'h0006_0000, 3, records);
    send_cmd(CL_XOR_START, owner, 32'h0006_0000, 3, 1'b0, 32'h1000_0000 + owner);
    check_members(owner, records);
    for (int c = 0; c < Columns; c++) expected[c] = CL_XOR_K[c];
    data = random_codeword();
    add_to(expected, data, Columns);
    send_member(owner, data);
    data = random_codeword();
    add_to(expected, data, 40);
    send_member(owner, data, 40);
    data = random_codeword();
    add_to(expected, data, Columns);
    send_member(owner, data);
    send_cmd(CL_XOR_REBUILD, owner, 0, 0, 1'b1, 0);
    wait_rebuild(owner, result, found);
    check(found, "member error: rebuilt codeword");
    if (found) begin
      int unsigned wrong;
      wrong = 0;
      for (int c = 0; c < Columns; c++) if (result[c] != expected[c]) wrong++;
      check(wrong == 0, $sformatf("member error: %0d columns wrong", wrong));
    end
  endtask

  // Two stripes at once with their members interleaved, and a third START
  // that waits while the second stripe's rebuild is held up by cl_post
  task automatic test_two_and_waiting();
    bit [255:0] records_a[$];
    bit [255:0] records_b[$];
    bit [255:0] records_c[$];
    codeword_t expected_a;
    codeword_t expected_b;
    codeword_t expected_c;
    codeword_t result;
    bit found;
    key_t a;
    key_t b;
    key_t c;
    a = 10'h111;
    b = 10'h122;
    c = 10'h133;
    write_list(32'h0007_0000, 4, records_a);
    write_list(32'h0007_1000, 3, records_b);
    write_list(32'h0007_2000, 2, records_c);
    send_cmd(CL_XOR_START, a, 32'h0007_0000, 4, 1'b0, 32'h1000_0000 + a);
    send_cmd(CL_XOR_START, b, 32'h0007_1000, 3, 1'b0, 32'h1000_0000 + b);
    check_members(a, records_a);
    check_members(b, records_b);
    for (int col = 0; col < Columns; col++) begin
      expected_a[col] = CL_XOR_K[col];
      expected_b[col] = '0;
      expected_c[col] = CL_XOR_K[col];
    end
    for (int unsigned m = 0; m < 4; m++) begin
      codeword_t data;
      data = random_codeword();
      add_to(expected_a, data, Columns);
      send_member(a, data);
      if (m < 3) begin
        data = random_codeword();
        add_to(expected_b, data, Columns);
        send_member(b, data);
      end
    end
    rebuild_ready_pct = 0;
    send_cmd(CL_XOR_REBUILD, b, 0, 0, 1'b0, 0);

    // The third START waits in the holding register with ready low
    send_cmd(CL_XOR_START, c, 32'h0007_2000, 2, 1'b0, 32'h1000_0000 + c);
    idle(300);
    check(!cmd_ready && event_count(c) == 0,
          "third START waits while two stripes hold the accumulators");
    rebuild_ready_pct = 70;
    wait_rebuild(b, result, found);
    check(found && result == expected_b, "two stripes: second rebuilt");
    for (int unsigned i = 0; i < 20 && !cmd_ready; i++) @(negedge clk);
    check(cmd_ready, "third START taken once the second stripe is rebuilt");
    send_cmd(CL_XOR_REBUILD, a, 0, 0, 1'b1, 0);
    wait_rebuild(a, result, found);
    check(found && result == expected_a, "two stripes: first rebuilt");

    check_members(c, records_c);
    for (int unsigned m = 0; m < 2; m++) begin
      codeword_t data;
      data = random_codeword();
      add_to(expected_c, data, Columns);
      send_member(c, data);
    end
    send_cmd(CL_XOR_REBUILD, c, 0, 0, 1'b1, 0);
    wait_rebuild(c, result, found);
    check(found && result == expected_c, "third stripe rebuilt");
  endtask

  // Aborts: during the list read, after some members, during the rebuild
  // stream, and of a job that holds nothing
  task automatic test_abort();
    bit [255:0] records[$];
    codeword_t data;
    codeword_t result;
    bit found;
    key_t owner;

    // While the list is still being read
    owner = 10'h144;
    write_list(32'h0008_0000, 31, records);
    rd_req_ready_pct = 10;
    send_cmd(CL_XOR_START, owner, 32'h0008_0000, 31, 1'b0, 0);
    idle(15);
    send_abort(owner);
    rd_req_ready_pct = 80;
    idle(300);

    // After two members
    owner = 10'h155;
    write_list(32'h0008_1000, 5, records);
    send_cmd(CL_XOR_START, owner, 32'h0008_1000, 5, 1'b0, 0);
    check_members(owner, records);
    for (int m = 0; m < 2; m++) begin
      data = random_codeword();
      send_member(owner, data);
    end
    send_abort(owner);
    // A late member of the aborted job is taken and dropped
    send_member(owner, random_codeword());

    // During the rebuild stream, which is finished acks_before the ack
    owner = 10'h166;
    rebuild_ready_pct = 30;
    write_list(32'h0008_2000, 1, records);
    send_cmd(CL_XOR_START, owner, 32'h0008_2000, 1, 1'b0, 32'h1000_0000 + owner);
    check_members(owner, records);
    data = random_codeword();
    send_member(owner, data);
    send_cmd(CL_XOR_REBUILD, owner, 0, 0, 1'b0, 0);
    while (!(rebuild_valid && rebuild_ready)) @(negedge clk);
    idle(5);
    begin
      int unsigned acks_before;
      acks_before = acks;
      abort.valid = 1'b1;
      abort.owner = owner;
      @(negedge clk);
      abort.valid = 1'b0;
      while (acks == acks_before) @(negedge clk);
      check(rebuild_column == 0, "abort during the rebuild: stream finished acks_before the ack");
      aborted[owner] = 1'b1;
      idle(30);
      check(acks == acks_before + 1, "abort during the rebuild: one ack");
    end
    rebuild_ready_pct = 70;
    if (rebuilds(owner) != 0) rebuilt_count[owner]--;

    // A job with no accumulator
    send_abort(10'h177);

    // Both accumulators are free again
    run_stripe(10'h188, 2, 32'h0008_3000, "after aborts, first");
    run_stripe(10'h199, 3, 32'h0008_4000, "after aborts, second");
  endtask

  // Lane model of one stripe
  task automatic lane_open(key_t owner);
    lane_taken[owner]  = 0;
    lane_done[owner]   = 0;
    lane_failed[owner] = 1'b0;
  endtask

  // Waits until the stripe's lane is full and its next record waits at the
  // head of the scheduler's queue
  task automatic wait_lane_full(key_t owner, string name);
    int unsigned waited;
    waited = 0;
    while (!(lane_taken[owner] == LanePositions && sched_q.size() != 0
             && sched_q[0].owner == owner) && waited < Wait) begin
      @(negedge clk);
      waited++;
    end
    check(lane_taken[owner] == LanePositions && sched_q.size() != 0 && sched_q[0].owner == owner,
          $sformatf("%s: lane full, %0d records taken", name, lane_taken[owner]));
  endtask

  // Lane cap: a 31-member stripe fills its lane while its members wait for
  // senses, and a 4-member stripe started then sends nothing and still
  // aborts. Then the first stripe's members accumulate one at a time, each
  // letting one more record in. A third stripe whose lane fails after two
  // members must still get its whole list, because its lane waits for the
  // last record.
  task automatic test_lane_cap();
    bit [255:0] records_a[$];
    bit [255:0] records_b[$];
    bit [255:0] records_c[$];
    codeword_t expected;
    codeword_t result;
    bit found;
    key_t a;
    key_t b;
    key_t c;
    int unsigned waited;
    a = 10'h2c1;
    b = 10'h2c2;
    c = 10'h2c3;
    foreach (expected[col]) expected[col] = '0;
    lane_open(a);
    lane_open(b);
    write_list(32'h0010_0000, 31, records_a);
    write_list(32'h0010_1000, 4, records_b);
    send_cmd(CL_XOR_START, a, 32'h0010_0000, 31, 1'b0, 32'h1000_0000 + a);
    wait_lane_full(a, "lane cap");
    send_cmd(CL_XOR_START, b, 32'h0010_1000, 4, 1'b0, 0);
    idle(400);
    check(lane_taken[a] == LanePositions, $sformatf(
          "lane cap: full lane took %0d records", lane_taken[a]));
    check(event_count(a) == LanePositions, "lane cap: seven records of the full lane");
    check(!events_sent.exists(b), "lane cap: no event of the second stripe");
    send_abort(b);
    while (event_count(b) != 0) void'(event_pop(b));

    for (int unsigned m = 0; m < 31; m++) begin
      codeword_t data;
      waited = 0;
      while (lane_taken[a] <= m && waited < Wait) begin
        @(negedge clk);
        waited++;
      end
      check(lane_taken[a] > m, $sformatf("lane cap: record %0d taken", m));
      data = random_codeword();
      add_to(expected, data, Columns);
      send_member(a, data);
      lane_done[a]++;
    end
    check_members(a, records_a);
    send_cmd(CL_XOR_REBUILD, a, 0, 0, 1'b0, 0);
    wait_rebuild(a, result, found);
    check(found && result == expected, "lane cap: full stripe rebuilt");

    lane_open(c);
    write_list(32'h0010_2000, 31, records_c);
    send_cmd(CL_XOR_START, c, 32'h0010_2000, 31, 1'b0, 0);
    for (int unsigned m = 0; m < 2; m++) begin
      waited = 0;
      while (lane_taken[c] <= m && waited < Wait) begin
        @(negedge clk);
        waited++;
      end
      send_member(c, random_codeword());
      lane_done[c]++;
    end
    lane_failed[c] = 1'b1;
    check_members(c, records_c);
    send_cmd(CL_XOR_RELEASE, c, 0, 0, 1'b0, 0);
    lane_taken.delete();
    lane_done.delete();
    lane_failed.delete();
    run_stripe(10'h2c4, 2, 32'h0010_3000, "after the lane cap");
  endtask

  // Lane cap after a list error. The full stripe's list fails on the record
  // after the one its lane refuses, so the LIST_ERROR stops our list while
  // it waits behind that record in the scheduler's queue. The second stripe
  // must still send nothing and abort. Then a member frees a position, the
  // lane takes the record and the error, and nothing follows the error.
  task automatic test_lane_cap_error();
    bit [255:0] records_a[$];
    bit [255:0] records_b[$];
    cl_xor_evt_t e;
    key_t a;
    key_t b;
    a = 10'h2d1;
    b = 10'h2d2;
    lane_open(a);
    lane_open(b);
    write_list(32'h0011_0000, 31, records_a);
    list_bad[(32'h0011_0000>>5)+LanePositions+1] = 1'b1;
    write_list(32'h0011_1000, 4, records_b);
    send_cmd(CL_XOR_START, a, 32'h0011_0000, 31, 1'b0, 0);
    wait_lane_full(a, "lane cap error");
    idle(100);
    check(
        sched_q.size() == SchedDepth && sched_q[1].owner == a
            && sched_q[1].kind == CL_XOR_EVT_LIST_ERROR,
        "lane cap error: LIST_ERROR queued behind the refused record");
    send_cmd(CL_XOR_START, b, 32'h0011_1000, 4, 1'b0, 0);
    idle(400);
    check(!events_sent.exists(b), "lane cap error: no event of the second stripe");
    send_abort(b);
    while (event_count(b) != 0) void'(event_pop(b));

    send_member(a, random_codeword());
    lane_done[a]++;
    wait_events(a, LanePositions + 2);
    idle(100);
    check(event_count(a) == LanePositions + 2, $sformatf(
          "lane cap error: %0d events of the failed list", event_count(a)));
    for (int unsigned m = 0; m <= LanePositions && event_count(a) > 0; m++) begin
      e = event_pop(a);
      check(e.kind == CL_XOR_EVT_MEMBER && e.member == m && e.block == records_a[m][47:32],
            $sformatf("lane cap error: member %0d", m));
    end
    if (event_count(a) > 0) begin
      e = event_pop(a);
      check(e.kind == CL_XOR_EVT_LIST_ERROR && e.member == LanePositions + 1, $sformatf(
            "lane cap error: kind %0d member %0d after the members", e.kind, e.member));
    end
    send_cmd(CL_XOR_RELEASE, a, 0, 0, 1'b0, 0);
    lane_taken.delete();
    lane_done.delete();
    lane_failed.delete();
    run_stripe(10'h2d3, 3, 32'h0011_2000, "after the lane cap error, first");
    run_stripe(10'h2d4, 2, 32'h0011_3000, "after the lane cap error, second");
  endtask

  // Lane cap and a MEMORY event. The second stripe's records are all taken
  // before a 9-member stripe fills its lane, so the refused record and the
  // one behind it fill the scheduler's queue and our event register is
  // empty. A double-bit error in the second stripe's accumulator must then
  // hold its MEMORY event back, and its abort must still be acknowledged.
  task automatic test_lane_cap_memory();
    bit [255:0] records_a[$];
    bit [255:0] records_b[$];
    codeword_t expected;
    codeword_t result;
    bit found;
    key_t a;
    key_t b;
    int unsigned uncorrected_before;
    a = 10'h2e1;
    b = 10'h2e2;
    lane_open(a);
    lane_open(b);
    write_list(32'h0012_0000, 4, records_b);
    write_list(32'h0012_1000, 9, records_a);
    send_cmd(CL_XOR_START, b, 32'h0012_0000, 4, 1'b0, 0);
    check_members(b, records_b);
    send_cmd(CL_XOR_START, a, 32'h0012_1000, 9, 1'b0, 32'h1000_0000 + a);
    wait_lane_full(a, "lane cap memory");
    idle(100);
    check(sched_q.size() == SchedDepth && !evt_valid,
          "lane cap memory: scheduler queue full and no event waiting");

    uncorrected_before = uncorrected_count;
    inject = '{
        armed: 1'b1,
        mem: CL_MEM_XOR,
        engine: 1'b0,
        double_bit: 1'b1,
        at_iter: 1'b0,
        iter: '0
    };
    send_member(b, random_codeword());
    send_member(b, random_codeword());
    idle(200);
    check(uncorrected_count == uncorrected_before + 1, $sformatf(
          "lane cap memory: %0d uncorrected events", uncorrected_count - uncorrected_before));
    check(events_sent[b] == 4, $sformatf(
          "lane cap memory: %0d events of the second stripe", events_sent[b]));
    send_abort(b);

    foreach (expected[col]) expected[col] = '0;
    for (int unsigned m = 0; m < 9; m++) begin
      codeword_t data;
      data = random_codeword();
      add_to(expected, data, Columns);
      send_member(a, data);
      lane_done[a]++;
    end
    check_members(a, records_a);
    send_cmd(CL_XOR_REBUILD, a, 0, 0, 1'b0, 0);
    wait_rebuild(a, result, found);
    check(found && result == expected, "lane cap memory: rebuilt codeword");
    lane_taken.delete();
    lane_done.delete();
    lane_failed.delete();
  endtask

  // REBUILD taken in the cycle the last member column arrives, while that
  // column still waits in the input queue
  task automatic test_rebuild_race();
    bit [255:0] records[$];
    codeword_t expected;
    codeword_t result;
    codeword_t data;
    bit found;
    key_t owner;
    owner = 10'h211;
    beat_gap_pct = 0;
    write_list(32'h000c_0000, 2, records);
    send_cmd(CL_XOR_START, owner, 32'h000c_0000, 2, 1'b0, 32'h1000_0000 + owner);
    check_members(owner, records);
    for (int c = 0; c < Columns; c++) expected[c] = CL_XOR_K[c];
    data = random_codeword();
    add_to(expected, data, Columns);
    send_member(owner, data);
    data = random_codeword();
    add_to(expected, data, Columns);
    fork
      send_member(owner, data);
      begin
        @(last_column_sent);
        cmd_valid = 1'b1;
        cmd = '0;
        cmd.kind = CL_XOR_REBUILD;
        cmd.owner = owner;
        cmd.even = 1'b1;
        #0.5;
        while (!cmd_ready) begin
          @(negedge clk);
          #0.5;
        end
        @(negedge clk);
        cmd_valid = 1'b0;
      end
    join
    wait_rebuild(owner, result, found);
    check(found && result == expected, "REBUILD with the last column still queued");
    beat_gap_pct = 20;
  endtask

  // Aborts that meet a START of the same job: one waiting in the holding
  // register while both accumulators are held, one waiting on the channel
  // behind it whose abort is followed by another, and one presented in the
  // abort cycle. None may leave an accumulator held.
  task automatic test_abort_start();
    bit [255:0] records[$];
    longint unsigned taken;
    key_t a;
    key_t b;
    key_t x;
    key_t y;
    a = 10'h201;
    b = 10'h202;
    x = 10'h203;
    y = 10'h207;
    write_list(32'h000a_0000, 2, records);
    write_list(32'h000a_1000, 2, records);
    write_list(32'h000a_2000, 2, records);
    send_cmd(CL_XOR_START, a, 32'h000a_0000, 2, 1'b0, 0);
    send_cmd(CL_XOR_START, b, 32'h000a_1000, 2, 1'b0, 0);
    wait_events(a, 2);
    wait_events(b, 2);
    send_cmd(CL_XOR_START, x, 32'h000a_2000, 2, 1'b0, 0);
    fork
      send_cmd(CL_XOR_START, y, 32'h000a_2000, 2, 1'b0, 0);
      begin
        idle(20);
        check(cmd_valid && !cmd_ready, "START of a fourth job waits behind the third");
        send_abort(y);
        send_abort(x);
      end
    join
    send_cmd(CL_XOR_RELEASE, a, 0, 0, 1'b0, 0);
    send_cmd(CL_XOR_RELEASE, b, 0, 0, 1'b0, 0);
    idle(50);
    check(event_count(x) == 0, "no event for a held START after its abort");
    check(event_count(y) == 0, "no event for a START taken after its abort and another");
    void'(event_pop(a));
    void'(event_pop(a));
    void'(event_pop(b));
    void'(event_pop(b));

    // START and abort of the same job in one cycle
    x = 10'h204;
    fork
      send_cmd(CL_XOR_START, x, 32'h000a_2000, 2, 1'b0, 0);
      begin
        int unsigned acks_before;
        acks_before = acks;
        @(negedge clk);
        abort.valid = 1'b1;
        abort.owner = x;
        @(negedge clk);
        abort.valid = 1'b0;
        idle(30);
        check(acks == acks_before + 1, "abort in the cycle of its START: one ack");
        aborted[x] = 1'b1;
      end
    join
    idle(100);
    check(event_count(x) == 0, "no event for a START taken in its abort cycle");

    // Both accumulators are free: two STARTs are taken at once
    taken = cycle;
    send_cmd(CL_XOR_START, 10'h205, 32'h000a_0000, 2, 1'b0, 0);
    send_cmd(CL_XOR_START, 10'h206, 32'h000a_1000, 2, 1'b0, 0);
    check(cycle - taken < 10, $sformatf("two STARTs after the aborts took %0d cycles", cycle - taken
          ));
    send_cmd(CL_XOR_RELEASE, 10'h205, 0, 0, 1'b0, 0);
    send_cmd(CL_XOR_RELEASE, 10'h206, 0, 0, 1'b0, 0);
    idle(100);
    while (event_count(10'h205) != 0) void'(event_pop(10'h205));
    while (event_count(10'h206) != 0) void'(event_pop(10'h206));
  endtask

  // Injected errors: a single-bit error is corrected and counted once, a
  // double-bit error ends the job with one MEMORY event
  task automatic test_inject();
    bit [255:0] records[$];
    codeword_t expected;
    codeword_t result;
    codeword_t data;
    cl_xor_evt_t e;
    bit found;
    key_t owner;
    int unsigned corrected_before;
    int unsigned uncorrected_before;
    int unsigned wrong;

    // Single, during the first of three members
    owner = 10'h1a1;
    corrected_before = corrected_count;
    write_list(32'h0009_0000, 3, records);
    send_cmd(CL_XOR_START, owner, 32'h0009_0000, 3, 1'b0, 32'h1000_0000 + owner);
    check_members(owner, records);
    for (int c = 0; c < Columns; c++) expected[c] = '0;
    inject = '{
        armed: 1'b1,
        mem: CL_MEM_XOR,
        engine: 1'b0,
        double_bit: 1'b0,
        at_iter: 1'b0,
        iter: '0
    };
    for (int m = 0; m < 3; m++) begin
      data = random_codeword();
      add_to(expected, data, Columns);
      send_member(owner, data);
    end
    check(!inject.armed, "single: injection applied");
    send_cmd(CL_XOR_REBUILD, owner, 0, 0, 1'b0, 0);
    wait_rebuild(owner, result, found);
    wrong = 0;
    for (int c = 0; c < Columns; c++) if (!found || result[c] != expected[c]) wrong++;
    check(found && wrong == 0, $sformatf("single: rebuilt codeword corrected, %0d wrong", wrong));
    idle(10);
    check(corrected_count == corrected_before + 1, $sformatf(
          "single: %0d corrected events", corrected_count - corrected_before));

    // Single, during the last member, found by the check pass
    owner = 10'h1a2;
    corrected_before = corrected_count;
    write_list(32'h0009_1000, 2, records);
    send_cmd(CL_XOR_START, owner, 32'h0009_1000, 2, 1'b0, 32'h1000_0000 + owner);
    check_members(owner, records);
    for (int c = 0; c < Columns; c++) expected[c] = CL_XOR_K[c];
    data = random_codeword();
    add_to(expected, data, Columns);
    send_member(owner, data);
    idle(5);
    inject = '{
        armed: 1'b1,
        mem: CL_MEM_XOR,
        engine: 1'b0,
        double_bit: 1'b0,
        at_iter: 1'b0,
        iter: '0
    };
    data = random_codeword();
    add_to(expected, data, Columns);
    send_member(owner, data);
    send_cmd(CL_XOR_REBUILD, owner, 0, 0, 1'b1, 0);
    wait_rebuild(owner, result, found);
    wrong = 0;
    for (int c = 0; c < Columns; c++) if (!found || result[c] != expected[c]) wrong++;
    check(found && wrong == 0, $sformatf("single at the end: %0d wrong", wrong));
    idle(10);
    check(corrected_count == corrected_before + 1, $sformatf(
          "single at the end: %0d corrected events", corrected_count - corrected_before));

    // Double, during the first member: MEMORY while members still come
    owner = 10'h1a3;
    uncorrected_before = uncorrected_count;
    write_list(32'h0009_2000, 3, records);
    send_cmd(CL_XOR_START, owner, 32'h0009_2000, 3, 1'b0, 32'h1000_0000 + owner);
    check_members(owner, records);
    inject = '{
        armed: 1'b1,
        mem: CL_MEM_XOR,
        engine: 1'b0,
        double_bit: 1'b1,
        at_iter: 1'b0,
        iter: '0
    };
    for (int m = 0; m < 3; m++) send_member(owner, random_codeword());
    wait_events(owner, 1);
    idle(20);
    check(event_count(owner) == 1, $sformatf("double: %0d events", event_count(owner)));
    if (event_count(owner) > 0) begin
      e = event_pop(owner);
      check(e.kind == CL_XOR_EVT_MEMORY, "double: MEMORY event");
    end
    check(uncorrected_count == uncorrected_before + 1, $sformatf(
          "double: %0d uncorrected events", uncorrected_count - uncorrected_before));
    send_cmd(CL_XOR_REBUILD, owner, 0, 0, 1'b1, 0);
    idle(200);
    check(rebuilds(owner) == 0, "double: no rebuild");
    check(event_count(owner) == 0, "double: nothing after MEMORY");

    // Double, during the last member: found by the check pass
    owner = 10'h1a4;
    uncorrected_before = uncorrected_count;
    write_list(32'h0009_3000, 2, records);
    send_cmd(CL_XOR_START, owner, 32'h0009_3000, 2, 1'b0, 32'h1000_0000 + owner);
    check_members(owner, records);
    send_member(owner, random_codeword());
    idle(5);
    inject = '{
        armed: 1'b1,
        mem: CL_MEM_XOR,
        engine: 1'b0,
        double_bit: 1'b1,
        at_iter: 1'b0,
        iter: '0
    };
    send_member(owner, random_codeword());
    idle(5);
    check(event_count(owner) == 0, "double at the end: no event before REBUILD");
    send_cmd(CL_XOR_REBUILD, owner, 0, 0, 1'b1, 0);
    wait_events(owner, 1);
    idle(200);
    if (event_count(owner) > 0) begin
      e = event_pop(owner);
      check(e.kind == CL_XOR_EVT_MEMORY, "double at the end: MEMORY event");
    end
    check(event_count(owner) == 0, "double at the end: one event");
    check(rebuilds(owner) == 0, "double at the end: no rebuild");
    check(uncorrected_count == uncorrected_before + 1, $sformatf(
          "double at the end: %0d uncorrected events", uncorrected_count - uncorrected_before));

    // Double in the last columns of a member, found by the next member's
    // last reads while REBUILD follows right behind
    owner = 10'h1a6;
    uncorrected_before = uncorrected_count;
    write_list(32'h0009_5000, 2, records);
    send_cmd(CL_XOR_START, owner, 32'h0009_5000, 2, 1'b0, 32'h1000_0000 + owner);
    check_members(owner, records);
    beat_gap_pct  = 0;
    evt_ready_pct = 0;
    for (int m = 0; m < 2; m++) begin
      send_member(owner, random_codeword());
      if (m == 0) begin
        inject = '{
            armed: 1'b1,
            mem: CL_MEM_XOR,
            engine: 1'b0,
            double_bit: 1'b1,
            at_iter: 1'b0,
            iter: '0
        };
      end
    end
    send_cmd(CL_XOR_REBUILD, owner, 0, 0, 1'b1, 0);
    idle(20);
    evt_ready_pct = 70;
    beat_gap_pct  = 20;
    wait_events(owner, 1);
    idle(200);
    if (event_count(owner) > 0) begin
      e = event_pop(owner);
      check(e.kind == CL_XOR_EVT_MEMORY, "double before REBUILD: MEMORY event");
    end
    check(event_count(owner) == 0, "double before REBUILD: one event");
    check(rebuilds(owner) == 0, "double before REBUILD: no rebuild");
    check(uncorrected_count == uncorrected_before + 1, $sformatf(
          "double before REBUILD: %0d uncorrected events", uncorrected_count - uncorrected_before));

    // Injection armed for another memory is left alone
    inject = '{
        armed: 1'b1,
        mem: CL_MEM_OUT,
        engine: 1'b0,
        double_bit: 1'b1,
        at_iter: 1'b0,
        iter: '0
    };
    run_stripe(10'h1a5, 2, 32'h0009_4000, "injection armed for another memory");
    check(inject.armed, "injection for another memory stays armed");
    inject.armed = 1'b0;
  endtask

  // Soft upsets: code bit 0 (and bit 1) of slice 0 of an accumulator word
  // flips in the array itself, with no write behind it, so the word keeps its
  // error through the check pass and the stream pass
  localparam int unsigned AccBanks = 4;

  `define CL_TB_ACC_ARRAY(bank) \
  u_dut.u_acc.g_bank[bank].u_ram.u_ram.g_group[0].u_group.g_one_port.u_ram.g_flop.mem_q

  task automatic upset(int unsigned acc, int unsigned column, bit double_bit);
    int unsigned address;
    logic [1:0] flip;
    address = acc * (Columns / AccBanks) + column / AccBanks;
    flip = {double_bit, 1'b1};
    case (column % AccBanks)
      0: `CL_TB_ACC_ARRAY(0) [address][1:0] ^= flip;
      1: `CL_TB_ACC_ARRAY(1) [address][1:0] ^= flip;
      2: `CL_TB_ACC_ARRAY(2) [address][1:0] ^= flip;
      default: `CL_TB_ACC_ARRAY(3) [address][1:0] ^= flip;
    endcase
  endtask

  function automatic int unsigned acc_of(key_t owner);
    return (u_dut.held[0] && u_dut.owner_q[0] == owner) ? 0 : 1;
  endfunction

  // One stripe of two members with an upset in one column, planted before
  // REBUILD or once the stream pass has started behind a stalled cl_post.
  // Every case must count its word exactly once. A double upset after the
  // check pass must leave without a MEMORY event, on a stream whose upset
  // column alone is marked, so that cl_post answers MEMORY.
  task automatic upset_stripe(key_t owner, int unsigned list_addr, bit double_bit, bit after_check,
                              string name, int unsigned column = Columns - 1);
    bit [255:0] records[$];
    codeword_t expected;
    codeword_t result;
    codeword_t data;
    cl_xor_evt_t e;
    bit found;
    int unsigned corrected_before;
    int unsigned uncorrected_before;
    int unsigned waited;
    int unsigned wrong;
    bit [Columns-1:0] marks;

    marks = '0;
    if (double_bit && after_check) marks[column] = 1'b1;
    corrected_before   = corrected_count;
    uncorrected_before = uncorrected_count;
    if (double_bit && after_check) marks_allowed[owner] = 1'b1;
    write_list(list_addr, 2, records);
    send_cmd(CL_XOR_START, owner, list_addr, 2, 1'b0, 32'h1000_0000 + owner);
    check_members(owner, records);
    for (int c = 0; c < Columns; c++) expected[c] = CL_XOR_K[c];
    for (int m = 0; m < 2; m++) begin
      data = random_codeword();
      add_to(expected, data, Columns);
      send_member(owner, data);
    end
    idle(10);
    if (!after_check) upset(acc_of(owner), column, double_bit);
    rebuild_ready_pct = after_check ? 0 : 70;
    send_cmd(CL_XOR_REBUILD, owner, 0, 0, 1'b1, 0);

    if (after_check) begin
      waited = 0;
      while (!rebuild_valid && waited < Wait) begin
        @(negedge clk);
        waited++;
      end
      check(rebuild_valid, $sformatf("%s: stream pass started", name));
      check(u_dut.u_acc.pass_stream_q && int'(u_dut.u_acc.pass_column_q) <= int'(column), $sformatf(
            "%s: column %0d not yet read by the stream pass", name, column));
      upset(acc_of(owner), column, double_bit);
      rebuild_ready_pct = 70;
    end

    if (double_bit && !after_check) begin
      wait_events(owner, 1);
      idle(200);
      if (event_count(owner) > 0) begin
        e = event_pop(owner);
        check(e.kind == CL_XOR_EVT_MEMORY, $sformatf("%s: MEMORY event", name));
      end
      check(event_count(owner) == 0, $sformatf("%s: one event", name));
      check(rebuilds(owner) == 0, $sformatf("%s: no rebuild", name));
    end else begin
      wait_rebuild(owner, result, found);
      check(found, $sformatf("%s: rebuilt", name));
      // A double upset in a column that has already been checked leaves the
      // stream pass with an uncorrectable column, so only the others compare
      wrong = 0;
      for (int c = 0; c < Columns; c++) begin
        if (!marks[c] && result[c] != expected[c]) wrong++;
      end
      check(wrong == 0, $sformatf("%s: %0d columns wrong", name, wrong));
      if (found) begin
        check(rebuilt_marks[owner] == marks, $sformatf(
              "%s: columns marked %h", name, rebuilt_marks[owner]));
      end
      idle(20);
      check(event_count(owner) == 0, $sformatf("%s: no event", name));
    end

    idle(10);
    check(corrected_count == corrected_before + (double_bit ? 0 : 1), $sformatf(
          "%s: %0d corrected events", name, corrected_count - corrected_before));
    check(uncorrected_count == uncorrected_before + (double_bit ? 1 : 0), $sformatf(
          "%s: %0d uncorrected events", name, uncorrected_count - uncorrected_before));
  endtask

  task automatic test_upset();
    upset_stripe(10'h1b1, 32'h000e_0000, 1'b0, 1'b0, "single upset before the check pass");
    upset_stripe(10'h1b2, 32'h000e_1000, 1'b0, 1'b1, "single upset after the check pass");
    upset_stripe(10'h1b3, 32'h000e_2000, 1'b1, 1'b0, "double upset before the check pass");
    upset_stripe(10'h1b4, 32'h000e_3000, 1'b1, 1'b1, "double upset after the check pass");

    // Accumulator 1, with a stripe holding accumulator 0, and a column in
    // the middle of the stream
    begin
      bit [255:0] records[$];
      write_list(32'h000e_4000, 1, records);
      send_cmd(CL_XOR_START, 10'h1b5, 32'h000e_4000, 1, 1'b0, 0);
      check_members(10'h1b5, records);
      check(acc_of(10'h1b5) == 0, "holder stripe on accumulator 0");
      upset_stripe(10'h1b6, 32'h000e_5000, 1'b1, 1'b1,
                   "double upset after the check pass, column 37 of accumulator 1", 37);
      send_cmd(CL_XOR_RELEASE, 10'h1b5, 0, 0, 1'b0, 0);
      idle(20);
      check(event_count(10'h1b5) == 0, "holder stripe: no event");
    end
  endtask

  // Random stripes, two at a time, each ending normally or with a list
  // error, a member error, a release or an abort at a random point. The
  // command channel, the member stream and the abort port are shared, so
  // each has a lock.
  bit cmd_lock;
  bit beat_lock;
  bit abort_lock;

  task automatic locked_cmd(cl_xor_cmd_e kind, key_t owner, int unsigned list_addr,
                            int unsigned members, bit even, int unsigned out_addr);
    while (cmd_lock) @(negedge clk);
    cmd_lock = 1'b1;
    send_cmd(kind, owner, list_addr, members, even, out_addr);
    cmd_lock = 1'b0;
  endtask

  task automatic locked_member(key_t owner, codeword_t data, int error_column = -1);
    while (beat_lock) @(negedge clk);
    beat_lock = 1'b1;
    send_member(owner, data, error_column);
    beat_lock = 1'b0;
  endtask

  task automatic locked_abort(key_t owner);
    while (abort_lock) @(negedge clk);
    abort_lock = 1'b1;
    send_abort(owner);
    abort_lock = 1'b0;
  endtask

  typedef enum int {
    END_NORMAL,
    END_LIST_ERROR,
    END_MEMBER_ERROR,
    END_RELEASE,
    END_ABORT_LIST,
    END_ABORT_MEMBERS,
    END_ABORT_REBUILD
  } ending_e;

  int unsigned random_stripes;
  int unsigned random_endings [7];

  task automatic random_stripe(key_t owner, int unsigned list_addr);
    bit [255:0] records[$];
    codeword_t expected;
    codeword_t result;
    codeword_t data;
    bit found;
    ending_e ending;
    int unsigned members;
    int unsigned roll;
    int unsigned stop_at;
    string name;

    roll = below(100);
    ending = roll < 55 ? END_NORMAL : roll < 62 ? END_LIST_ERROR : roll < 69 ? END_MEMBER_ERROR :
        roll < 76 ? END_RELEASE : roll < 83 ? END_ABORT_LIST : roll < 91 ? END_ABORT_MEMBERS :
        END_ABORT_REBUILD;
    members = 1 + below(ending == END_LIST_ERROR ? 30 : 8);
    if (ending == END_LIST_ERROR && members < 2) members = 2;
    stop_at = below(members);
    name = $sformatf("random stripe %h (%s, %0d members)", owner, ending.name(), members);
    random_stripes++;
    random_endings[ending]++;

    write_list(list_addr, members, records);
    if (ending == END_LIST_ERROR) list_bad[(list_addr>>5)+stop_at] = 1'b1;
    locked_cmd(CL_XOR_START, owner, list_addr, members, 1'b0, 32'h1000_0000 + owner);

    if (ending == END_ABORT_LIST) begin
      idle(below(40));
      locked_abort(owner);
      return;
    end
    if (ending == END_LIST_ERROR) begin
      cl_xor_evt_t e;
      wait_events(owner, stop_at + 1);
      idle(300);
      check(event_count(owner) == stop_at + 1, $sformatf(
            "%s: %0d events for an error on record %0d", name, event_count(owner), stop_at));
      for (int unsigned m = 0; m < stop_at && event_count(owner) > 1; m++) begin
        e = event_pop(owner);
        check(e.kind == CL_XOR_EVT_MEMBER && e.member == m, $sformatf(
              "%s: member %0d before the error", name, m));
      end
      e = event_pop(owner);
      check(e.kind == CL_XOR_EVT_LIST_ERROR && e.member == stop_at, $sformatf(
            "%s: LIST_ERROR last, for member %0d", name, stop_at));
      locked_cmd(CL_XOR_RELEASE, owner, 0, 0, 1'b0, 0);
      return;
    end

    check_members(owner, records);
    for (int c = 0; c < Columns; c++) expected[c] = (members % 2 == 0) ? CL_XOR_K[c] : '0;
    for (int unsigned m = 0; m < members; m++) begin
      if (m == stop_at && ending == END_ABORT_MEMBERS) begin
        locked_abort(owner);
        return;
      end
      if (m == stop_at && ending == END_RELEASE) begin
        locked_cmd(CL_XOR_RELEASE, owner, 0, 0, 1'b0, 0);
        return;
      end
      data = random_codeword();
      if (m == stop_at && ending == END_MEMBER_ERROR) begin
        int unsigned error_column;
        error_column = below(Columns);
        add_to(expected, data, error_column);
        locked_member(owner, data, error_column);
      end else begin
        add_to(expected, data, Columns);
        locked_member(owner, data);
      end
    end
    locked_cmd(CL_XOR_REBUILD, owner, 0, 0, members % 2 == 0, 0);
    if (ending == END_ABORT_REBUILD) begin
      idle(below(150));
      locked_abort(owner);
      if (rebuilds(owner) != 0) begin
        wait_rebuild(owner, result, found);
        check(result == expected, $sformatf("%s: rebuilt before the abort", name));
      end
      return;
    end
    wait_rebuild(owner, result, found);
    check(found && result == expected, $sformatf("%s: rebuilt codeword", name));
    check(event_count(owner) == 0, $sformatf("%s: no extra events", name));
  endtask

  task automatic test_random(int unsigned rounds);
    cmd_lock = 1'b0;
    beat_lock = 1'b0;
    abort_lock = 1'b0;
    random_stripes = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      key_t a;
      key_t b;
      int unsigned base_a;
      int unsigned base_b;
      a = key_t'(10'h300 + 2 * r);
      b = key_t'(10'h301 + 2 * r);
      // List bases near 4 KB boundaries now and then
      base_a = 32'h0010_0000 + r * 32'h2000 + (below(2) ? 32'h1000 - 32 * below(8) : 0);
      base_b = base_a + 32'h8_0000;
      evt_ready_pct = 40 + below(61);
      rebuild_ready_pct = 30 + below(71);
      beat_gap_pct = below(40);
      fork
        random_stripe(a, base_a);
        begin
          idle(below(200));
          random_stripe(b, base_b);
        end
        // A single-bit error now and then, which must never show in the data
        if (below(100) < 30) begin
          idle(below(400));
          inject = '{
              armed: 1'b1,
              mem: CL_MEM_XOR,
              engine: 1'b0,
              double_bit: 1'b0,
              at_iter: 1'b0,
              iter: '0
          };
        end
      join
      inject.armed = 1'b0;
      idle(50);
    end
    evt_ready_pct = 70;
    rebuild_ready_pct = 70;
    beat_gap_pct = 20;
    // Both accumulators come back
    run_stripe(10'h3f0, 2, 32'h000d_0000, "after the random stripes, first");
    run_stripe(10'h3f1, 3, 32'h000d_1000, "after the random stripes, second");
    $display(
        "random: %0d stripes, endings normal %0d, list error %0d, member error %0d, release %0d, abort in list %0d, in members %0d, in rebuild %0d",
        random_stripes, random_endings[END_NORMAL], random_endings[END_LIST_ERROR],
        random_endings[END_MEMBER_ERROR], random_endings[END_RELEASE],
        random_endings[END_ABORT_LIST], random_endings[END_ABORT_MEMBERS],
        random_endings[END_ABORT_REBUILD]);
  endtask

  // Protocol errors that the assertions must catch; these runs must fail
  task automatic test_bad_order();
    bit [255:0] records[$];
    codeword_t data;
    write_list(32'h000b_0000, 2, records);
    send_cmd(CL_XOR_START, 10'h301, 32'h000b_0000, 2, 1'b0, 0);
    wait_events(10'h301, 2);
    data = random_codeword();
    @(negedge clk);
    beat_valid  = 1'b1;
    beat.owner  = 10'h301;
    beat.error  = 1'b0;
    beat.last   = 1'b0;
    beat.column = 7'd0;
    beat.data   = data[0];
    @(negedge clk);
    beat.column = 7'd2;
    beat.data   = data[2];
    @(negedge clk);
    beat_valid = 1'b0;
    idle(10);
  endtask

  task automatic test_bad_owner();
    codeword_t data;
    data = random_codeword();
    send_member(10'h302, data);
    idle(10);
  endtask

  // Main sequence
  initial begin
    int unsigned seed;
    int unsigned injections;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "all";
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    evt_ready_pct = 70;
    rebuild_ready_pct = 70;
    rd_req_ready_pct = 80;
    beat_gap_pct = 20;
    list_gap_pct = 20;
    cmd_valid = 1'b0;
    cmd = '0;
    beat_valid = 1'b0;
    beat = '0;
    abort = '0;
    inject = '0;
    reset_dut(5);
    repeat (5) @(negedge clk);

    if (test == "all" || test == "small") test_small();
    if (test == "all" || test == "31") test_31();
    if (test == "all" || test == "rate") test_full_rate();
    if (test == "all" || test == "list_rate") test_list_rate();
    if (test == "all" || test == "list_error") test_list_error();
    if (test == "all" || test == "member_error") test_member_error();
    if (test == "all" || test == "two") test_two_and_waiting();
    if (test == "all" || test == "abort") test_abort();
    if (test == "all" || test == "abort_start") test_abort_start();
    if (test == "all" || test == "rebuild_race") test_rebuild_race();
    if (test == "all" || test == "lane_cap") test_lane_cap();
    if (test == "all" || test == "lane_cap_error") test_lane_cap_error();
    if (test == "all" || test == "lane_cap_memory") test_lane_cap_memory();
    if (test == "all" || test == "inject") begin
      injections = inject_count;
      test_inject();
      check(inject_count == injections + 5, $sformatf(
            "%0d injections applied", inject_count - injections));
    end
    if (test == "all" || test == "upset") test_upset();
    if (test == "all" || test == "random") test_random(60);
    if (test == "bad_order") test_bad_order();
    if (test == "bad_owner") test_bad_owner();

    idle(50);

    $display("tb_xor: test %s, seed %0d, %0d checks, %0d failures", test, seed, passed + failed,
             failed);
    if (failed != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

  initial begin
    wait (cycle == CycleLimit);
    $display("FAIL time-out at cycle %0d", cycle);
    $fatal(1, "time-out");
  end

endmodule
