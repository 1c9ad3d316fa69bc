// Staging buffer model: AXI4 subordinate over a sparse byte-addressed memory
module cl_tb_axi_mem
  import cl_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         awvalid_i,
    output logic         awready_o,
    input  logic [  3:0] awid_i,
    input  logic [ 31:0] awaddr_i,
    input  logic [  7:0] awlen_i,
    input  logic [  2:0] awsize_i,
    input  logic [  1:0] awburst_i,
    input  logic [  3:0] awcache_i,
    input  logic [  2:0] awprot_i,
    input  logic         wvalid_i,
    output logic         wready_o,
    input  logic [255:0] wdata_i,
    input  logic [ 31:0] wstrb_i,
    input  logic         wlast_i,
    output logic         bvalid_o,
    input  logic         bready_i,
    output logic [  3:0] bid_o,
    output logic [  1:0] bresp_o,
    input  logic         arvalid_i,
    output logic         arready_o,
    input  logic [  3:0] arid_i,
    input  logic [ 31:0] araddr_i,
    input  logic [  7:0] arlen_i,
    input  logic [  2:0] arsize_i,
    input  logic [  1:0] arburst_i,
    input  logic [  3:0] arcache_i,
    input  logic [  2:0] arprot_i,
    output logic         rvalid_o,
    input  logic         rready_i,
    output logic [  3:0] rid_o,
    output logic [255:0] rdata_o,
    output logic [  1:0] rresp_o,
    output logic         rlast_o
);

  localparam int unsigned BeatBytes = 32;
  localparam int unsigned MaxOutstanding = 32;
  localparam int unsigned Ids = 16;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } wbeat_t;

  // An address window whose bursts fail: the first `skip` matching bursts pass, the next
  // `count` fail (count < 0 fails all later ones)
  typedef struct {
    bit              write;
    int              id;
    longint unsigned lo;
    longint unsigned hi;
    int              skip;
    int              count;
    bit              one_beat;
  } error_rule_t;

  // A write error placed by content: the burst that carries beat `beat` of a slot with exactly
  // this data fails, in whichever slot of the window the block put it
  typedef struct {
    int              id;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned slot_bytes;
    int              beat;
    logic [255:0]    data;
    bit              armed;
  } data_rule_t;

  // A read error placed on one beat: the first read burst of client `id` that carries the beat
  // at `addr` answers that beat with `resp` and its other beats OKAY
  typedef struct {
    int              id;
    longint unsigned addr;
    logic [1:0]      resp;
    bit              armed;
  } beat_rule_t;

  // Knobs, set by the test
  int                      aw_ready_pct = 70;
  int                      w_ready_pct = 80;
  int                      ar_ready_pct = 70;
  int                      b_valid_pct = 70;
  int                      r_valid_pct = 80;
  int                      b_delay_max = 20;
  int                      r_delay_max = 30;
  bit                      interleave = 1'b1;
  bit                      check_r_stall = 1'b1;
  int                      w_gap_limit = 16;
  int                      decerr_pct = 0;
  // A stray B and R response and every ready shown from the next reset on, and through the
  // first three edges after it, when the block may not take them yet
  bit                      reset_stray;
  int                      stray_edges;
  int                      stray_taken;

  // State
  logic            [255:0] mem                     [longint unsigned];
  error_rule_t             rules                   [  $];
  data_rule_t              data_rules              [  $];
  beat_rule_t              beat_rules              [  $];
  axi_burst_t              aw_q                    [  $];
  wbeat_t                  w_pending               [  $];
  axi_burst_t              b_q                     [Ids]              [$];
  axi_burst_t              r_q                     [Ids]              [$];
  axi_burst_t              burst_log               [  $];
  // Every failed write burst in order
  axi_burst_t              failed_writes           [  $];
  tb_random                rng;
  longint unsigned         cycle;
  int                      writes_outstanding;
  int                      reads_outstanding;
  int                      max_outstanding_seen;
  int                      w_wait_cycles;
  int                      failed_read_bursts;
  int                      failed_read_beats;
  int                      r_cur_id;
  bit                      r_presenting;
  bit                      b_presenting;
  int                      b_cur_id;

  // Previous-cycle handshake state for the stability checks
  logic                    aw_hold_q;
  logic            [ 55:0] aw_payload_q;
  logic                    w_hold_q;
  logic            [288:0] w_payload_q;
  logic                    ar_hold_q;
  logic            [ 55:0] ar_payload_q;

  initial begin
    failed_read_bursts = 0;
    failed_read_beats = 0;
    writes_outstanding = 0;
    reads_outstanding = 0;
    max_outstanding_seen = 0;
    w_wait_cycles = 0;
    r_cur_id = -1;
    r_presenting = 0;
    b_presenting = 0;
    b_cur_id = -1;
    reset_stray = 1'b0;
    stray_edges = 0;
    stray_taken = 0;
    rng = new(64'h1234);
    cycle = 0;
  end

  function automatic void seed(longint unsigned value);
    rng = new(value);
  endfunction

  // Backdoor access
  function automatic logic [255:0] beat_at(longint unsigned index);
    if (mem.exists(index)) return mem[index];
    return {8{32'hBAD0_0000 | 32'(index[15:0])}};
  endfunction

  function automatic void write_beat(longint unsigned addr, logic [255:0] data);
    mem[addr/BeatBytes] = data;
  endfunction

  function automatic logic [255:0] read_beat(longint unsigned addr);
    return beat_at(addr / BeatBytes);
  endfunction

  function automatic void write_bytes(longint unsigned addr, input byte unsigned data[]);
    for (int i = 0; i < data.size(); i++) begin
      longint unsigned byte_addr;
      longint unsigned index;
      logic [255:0] beat;
      byte_addr = addr + longint'(i);
      index = byte_addr / BeatBytes;
      beat = beat_at(index);
      beat[8*int'(byte_addr%BeatBytes)+:8] = data[i];
      mem[index] = beat;
    end
  endfunction

  function automatic void read_bytes(longint unsigned addr, int length,
                                     output byte unsigned data[]);
    data = new[length];
    for (int i = 0; i < length; i++) begin
      longint unsigned byte_addr;
      logic [255:0] beat;
      byte_addr = addr + longint'(i);
      beat = beat_at(byte_addr / BeatBytes);
      data[i] = beat[8*int'(byte_addr%BeatBytes)+:8];
    end
  endfunction

  function automatic void fill(longint unsigned addr, int length, logic [7:0] value);
    byte unsigned data[];
    data = new[length];
    foreach (data[i]) data[i] = value;
    write_bytes(addr, data);
  endfunction

  function automatic void add_rule(bit write, int id, longint unsigned lo, longint unsigned hi,
                                   int skip, int count, bit one_beat);
    error_rule_t rule;
    rule.write = write;
    rule.id = id;
    rule.lo = lo;
    rule.hi = hi;
    rule.skip = skip;
    rule.count = count;
    rule.one_beat = one_beat;
    rules.push_back(rule);
  endfunction

  function automatic void add_data_rule(int id, longint unsigned lo, longint unsigned hi,
                                        longint unsigned slot_bytes, int beat, logic [255:0] data);
    data_rule_t rule;
    rule.id = id;
    rule.lo = lo;
    rule.hi = hi;
    rule.slot_bytes = slot_bytes;
    rule.beat = beat;
    rule.data = data;
    rule.armed = 1'b1;
    data_rules.push_back(rule);
  endfunction

  function automatic void add_read_beat_rule(int id, longint unsigned addr, logic [1:0] resp);
    beat_rule_t rule;
    rule.id = id;
    rule.addr = addr;
    rule.resp = resp;
    rule.armed = 1'b1;
    beat_rules.push_back(rule);
  endfunction

  function automatic bit read_beat_rule_armed(longint unsigned addr);
    foreach (beat_rules[i]) if (beat_rules[i].armed && beat_rules[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // Rules of a window that will not be used any more (a stopped job's staging slots)
  function automatic void drop_rules(longint unsigned lo, longint unsigned hi);
    foreach (rules[i]) if (rules[i].lo < hi && rules[i].hi > lo) rules[i].count = 0;
    foreach (data_rules[i])
    if (data_rules[i].lo < hi && data_rules[i].hi > lo) data_rules[i].armed = 1'b0;
    foreach (beat_rules[i])
    if (beat_rules[i].addr >= lo && beat_rules[i].addr < hi) beat_rules[i].armed = 1'b0;
  endfunction

  function automatic void clear_rules();
    rules.delete();
    data_rules.delete();
    beat_rules.delete();
  endfunction

  function automatic int rules_pending();
    int pending;
    pending = 0;
    foreach (rules[i]) if (rules[i].count != 0) pending++;
    foreach (data_rules[i]) if (data_rules[i].armed) pending++;
    foreach (beat_rules[i]) if (beat_rules[i].armed) pending++;
    return pending;
  endfunction

  function automatic bit match_beat_fail(ref axi_burst_t burst);
    foreach (beat_rules[i]) begin
      if (!beat_rules[i].armed || beat_rules[i].id != burst.id) continue;
      if (beat_rules[i].addr < burst.addr ||
          beat_rules[i].addr >= burst.addr + longint'((burst.len + 1) * BeatBytes))
        continue;
      beat_rules[i].armed = 1'b0;
      burst.fail = 1'b1;
      burst.decerr = beat_rules[i].resp == RESP_DECERR;
      burst.fail_beat = int'((beat_rules[i].addr - burst.addr) / BeatBytes);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit match_data_fail(int id, longint unsigned addr, logic [255:0] data);
    foreach (data_rules[i]) begin
      if (!data_rules[i].armed || data_rules[i].id != id) continue;
      if (addr < data_rules[i].lo || addr >= data_rules[i].hi) continue;
      if ((addr - data_rules[i].lo) % data_rules[i].slot_bytes / BeatBytes != longint'(data_rules[i].beat))
        continue;
      if (data != data_rules[i].data) continue;
      data_rules[i].armed = 1'b0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit idle();
    if (aw_q.size() != 0 || w_pending.size() != 0) return 1'b0;
    for (int id = 0; id < Ids; id++) if (b_q[id].size() != 0 || r_q[id].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Write bursts into [lo, hi) that have not had their response
  function automatic int writes_open(longint unsigned lo, longint unsigned hi);
    int count;
    count = 0;
    foreach (aw_q[i])
    if (aw_q[i].addr < hi && aw_q[i].addr + longint'((aw_q[i].len + 1) * BeatBytes) > lo) count++;
    for (int id = 0; id < Ids; id++)
    foreach (b_q[id][i])
    if (b_q[id][i].addr < hi && b_q[id][i].addr + longint'((b_q[id][i].len + 1) * BeatBytes) > lo)
      count++;
    return count;
  endfunction

  function automatic bit match_fail(bit write, int id, longint unsigned addr, int len,
                                    output bit one_beat);
    longint unsigned last;
    last = addr + longint'((len + 1) * BeatBytes);
    one_beat = 1'b0;
    foreach (rules[i]) begin
      if (rules[i].write != write) continue;
      if (rules[i].id >= 0 && rules[i].id != id) continue;
      if (addr >= rules[i].hi || last <= rules[i].lo) continue;
      if (rules[i].count == 0) continue;
      if (rules[i].skip > 0) begin
        rules[i].skip--;
        continue;
      end
      if (rules[i].count > 0) rules[i].count--;
      one_beat = rules[i].one_beat;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Burst rules shared by AW and AR
  function automatic void check_request(string channel, int id, logic [31:0] addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                        logic [2:0] prot);
    longint unsigned end_offset;
    end_offset = longint'(addr[11:0]) + longint'((int'(len) + 1) * BeatBytes);
    if (len > 8'd15) tb_fail($sformatf("%s addr 0x%08h len %0d above 15", channel, addr, len));
    if (size != 3'd5) tb_fail($sformatf("%s addr 0x%08h size %0d, not 5", channel, addr, size));
    if (burst != 2'b01)
      tb_fail($sformatf("%s addr 0x%08h burst %0d, not INCR", channel, addr, burst));
    if (addr[4:0] != '0) tb_fail($sformatf("%s addr 0x%08h not 32-byte aligned", channel, addr));
    if (end_offset > 4096)
      tb_fail($sformatf("%s addr 0x%08h len %0d crosses 4 KB", channel, addr, len));
    if (cache != 4'b0011)
      tb_fail($sformatf("%s addr 0x%08h cache %b, not 0011", channel, addr, cache));
    if (prot != 3'b000) tb_fail($sformatf("%s addr 0x%08h prot %b, not 000", channel, addr, prot));
    if (id > 1) tb_fail($sformatf("%s addr 0x%08h id %0d, not a client id", channel, addr, id));
  endfunction

  function automatic void drain_write_data();
    while (aw_q.size() != 0 && w_pending.size() != 0) begin
      wbeat_t beat;
      longint unsigned index;
      beat  = w_pending.pop_front();
      index = aw_q[0].addr / BeatBytes + longint'(aw_q[0].beat);
      if (beat.strb != '1) begin
        tb_fail($sformatf(
                "W id %0d addr 0x%08h beat %0d strobes %h not all set",
                aw_q[0].id,
                aw_q[0].addr,
                aw_q[0].beat,
                beat.strb
                ));
      end
      if (beat.last != (aw_q[0].beat == aw_q[0].len)) begin
        tb_fail($sformatf(
                "W id %0d addr 0x%08h beat %0d of len %0d has wlast %0b",
                aw_q[0].id,
                aw_q[0].addr,
                aw_q[0].beat,
                aw_q[0].len,
                beat.last
                ));
      end
      if (!aw_q[0].fail && match_data_fail(aw_q[0].id, index * BeatBytes, beat.data)) begin
        aw_q[0].fail   = 1'b1;
        aw_q[0].decerr = rng.chance(decerr_pct);
      end
      if (!aw_q[0].fail) mem[index] = beat.data;
      aw_q[0].beat++;
      if (aw_q[0].beat > aw_q[0].len) begin
        axi_burst_t done;
        done = aw_q.pop_front();
        done.due = cycle + longint'(rng.range(0, b_delay_max));
        b_q[done.id].push_back(done);
        burst_log.push_back(done);
        if (done.fail) failed_writes.push_back(done);
      end
    end
  endfunction

  function automatic int pick_id(bit write);
    int candidates[$];
    for (int id = 0; id < Ids; id++) begin
      if (write) begin
        if (b_q[id].size() != 0 && b_q[id][0].due <= cycle) candidates.push_back(id);
      end else begin
        if (r_q[id].size() != 0 && r_q[id][0].due <= cycle) candidates.push_back(id);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  function automatic void reset_state();
    aw_q.delete();
    w_pending.delete();
    for (int id = 0; id < Ids; id++) begin
      b_q[id].delete();
      r_q[id].delete();
    end
    writes_outstanding = 0;
    reads_outstanding = 0;
    w_wait_cycles = 0;
    r_presenting = 1'b0;
    b_presenting = 1'b0;
    r_cur_id = -1;
    b_cur_id = -1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
      aw_hold_q <= 1'b0;
      w_hold_q <= 1'b0;
      ar_hold_q <= 1'b0;
      if (reset_stray) begin
        stray_edges <= 3;
        awready_o <= 1'b1;
        wready_o <= 1'b1;
        arready_o <= 1'b1;
        bvalid_o <= 1'b1;
        bid_o <= 4'(rng.range(0, 1));
        bresp_o <= RESP_SLVERR;
        rvalid_o <= 1'b1;
        rid_o <= 4'(rng.range(0, 1));
        rdata_o <= {8{32'hBAD5_7A7E}};
        rresp_o <= RESP_SLVERR;
        rlast_o <= 1'b1;
      end
    end else if (stray_edges > 0) begin
      // The block must not take the stray response yet; it is withdrawn after the third edge
      cycle++;
      reset_stray = 1'b0;
      if ((bvalid_o && bready_i) || (rvalid_o && rready_i)) begin
        stray_taken++;
        tb_fail("AXI4 response taken within three edges of the reset release");
      end
      if (awvalid_i || wvalid_i || arvalid_i)
        tb_fail("AXI4 request shown within three edges of the reset release");
      stray_edges <= stray_edges - 1;
      if (stray_edges == 1) begin
        awready_o <= 1'b0;
        wready_o <= 1'b0;
        arready_o <= 1'b0;
        bvalid_o <= 1'b0;
        rvalid_o <= 1'b0;
        rlast_o <= 1'b0;
      end
    end else begin
      cycle++;

      // Stability of manager payloads while waiting
      if (aw_hold_q) begin
        if (!awvalid_i) tb_fail("AW valid dropped before ready");
        else if ({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i} != aw_payload_q)
          tb_fail("AW payload changed before ready");
      end
      if (w_hold_q) begin
        if (!wvalid_i) tb_fail("W valid dropped before ready");
        else if ({wdata_i, wstrb_i, wlast_i} != w_payload_q)
          tb_fail("W payload changed before ready");
      end
      if (ar_hold_q) begin
        if (!arvalid_i) tb_fail("AR valid dropped before ready");
        else if ({arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i} != ar_payload_q)
          tb_fail("AR payload changed before ready");
      end
      aw_hold_q <= awvalid_i && !awready_o;
      aw_payload_q <= {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i};
      w_hold_q <= wvalid_i && !wready_o;
      w_payload_q <= {wdata_i, wstrb_i, wlast_i};
      ar_hold_q <= arvalid_i && !arready_o;
      ar_payload_q <= {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i};

      // AW
      if (awvalid_i && awready_o) begin
        axi_burst_t burst;
        bit one_beat;
        check_request("AW", int'(awid_i), awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i,
                      awprot_i);
        burst.write = 1'b1;
        burst.id = int'(awid_i);
        burst.addr = longint'(awaddr_i);
        burst.len = int'(awlen_i);
        burst.fail = match_fail(1'b1, burst.id, burst.addr, burst.len, one_beat);
        burst.decerr = burst.fail && rng.chance(decerr_pct);
        burst.fail_beat = -1;
        burst.beat = 0;
        burst.start = cycle;
        aw_q.push_back(burst);
        writes_outstanding++;
      end

      // W
      if (wvalid_i && wready_o) begin
        wbeat_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        w_pending.push_back(beat);
      end
      drain_write_data();

      // A burst whose address was taken must see its data without a long gap
      if (aw_q.size() != 0 && !wvalid_i) begin
        w_wait_cycles++;
        if (w_wait_cycles == w_gap_limit + 1) begin
          tb_fail($sformatf(
                  "W channel stalled %0d cycles with write burst id %0d addr 0x%08h open",
                  w_wait_cycles,
                  aw_q[0].id,
                  aw_q[0].addr
                  ));
        end
      end else begin
        w_wait_cycles = 0;
      end

      // B
      if (bvalid_o && bready_i) begin
        void'(b_q[b_cur_id].pop_front());
        writes_outstanding--;
        b_presenting = 1'b0;
      end
      if (!b_presenting) begin
        int id;
        id = rng.chance(b_valid_pct) ? pick_id(1'b1) : -1;
        if (id >= 0) begin
          b_presenting = 1'b1;
          b_cur_id = id;
          bvalid_o <= 1'b1;
          bid_o <= 4'(id);
          bresp_o <= !b_q[id][0].fail ? RESP_OKAY : b_q[id][0].decerr ? RESP_DECERR : RESP_SLVERR;
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      // AR
      if (arvalid_i && arready_o) begin
        axi_burst_t burst;
        bit one_beat;
        check_request("AR", int'(arid_i), araddr_i, arlen_i, arsize_i, arburst_i, arcache_i,
                      arprot_i);
        burst.write = 1'b0;
        burst.id = int'(arid_i);
        burst.addr = longint'(araddr_i);
        burst.len = int'(arlen_i);
        burst.fail = match_fail(1'b0, burst.id, burst.addr, burst.len, one_beat);
        burst.decerr = burst.fail && rng.chance(decerr_pct);
        burst.fail_beat = (burst.fail && one_beat) ? rng.range(0, burst.len) : -1;
        if (!burst.fail) void'(match_beat_fail(burst));
        burst.beat = 0;
        burst.start = cycle;
        burst.due = cycle + longint'(rng.range(0, r_delay_max));
        r_q[burst.id].push_back(burst);
        reads_outstanding++;
        if (burst.fail) begin
          failed_read_bursts++;
          failed_read_beats += (burst.fail_beat >= 0) ? 1 : burst.len + 1;
        end
      end

      // R
      if (rvalid_o && !rready_i && check_r_stall) begin
        tb_fail($sformatf("R channel stalled: rready low with id %0d beat pending", rid_o));
      end
      if (rvalid_o && rready_i) begin
        r_q[r_cur_id][0].beat++;
        if (r_q[r_cur_id][0].beat > r_q[r_cur_id][0].len) begin
          burst_log.push_back(r_q[r_cur_id].pop_front());
          reads_outstanding--;
        end
        r_presenting = 1'b0;
      end
      if (!r_presenting) begin
        int id;
        id = -1;
        if (rng.chance(r_valid_pct)) begin
          if (!interleave && r_cur_id >= 0 && r_q[r_cur_id].size() != 0 && r_q[r_cur_id][0].beat != 0)
            id = r_cur_id;
          else id = pick_id(1'b0);
        end
        if (id >= 0) begin
          axi_burst_t head;
          bit bad;
          head = r_q[id][0];
          bad = head.fail && (head.fail_beat < 0 || head.fail_beat == head.beat);
          r_presenting = 1'b1;
          r_cur_id = id;
          rvalid_o <= 1'b1;
          rid_o <= 4'(id);
          rdata_o <= beat_at(head.addr / BeatBytes + longint'(head.beat));
          rresp_o <= !bad ? RESP_OKAY : head.decerr ? RESP_DECERR : RESP_SLVERR;
          rlast_o <= (head.beat == head.len);
        end else begin
          rvalid_o <= 1'b0;
          rlast_o  <= 1'b0;
        end
      end

      if (writes_outstanding + reads_outstanding > MaxOutstanding) begin
        tb_fail($sformatf(
                "%0d bursts outstanding, above %0d",
                writes_outstanding + reads_outstanding,
                MaxOutstanding
                ));
      end
      if (writes_outstanding + reads_outstanding > max_outstanding_seen)
        max_outstanding_seen = writes_outstanding + reads_outstanding;

      // Ready for the next cycle
      awready_o <= rng.chance(aw_ready_pct);
      wready_o  <= rng.chance(w_ready_pct);
      arready_o <= rng.chance(ar_ready_pct);
    end
  end

endmodule
