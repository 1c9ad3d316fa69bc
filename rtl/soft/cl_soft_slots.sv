// Soft slots: sense planes accumulated from the sense tap
//
// Each of the four slots keeps three planes (h, s-1 ^ s+1, s-2 ^ s+2) in its
// own 1R1W RAMs of 256-bit words behind SECDED. Two tap beats make one word:
// the first sense of a plane writes the word and the second reads it at its
// odd beat and writes back the XOR two cycles later. A read of the second
// sense that finds a double-bit error poisons the slot, because the merged
// word would be stored with good check bits. The loader reads the planes it
// needs of one word per cycle, and the tap has the read ports first.
`include "cl_assert.svh"

module cl_soft_slots
  import cl_pkg::*;
#(
    parameter int unsigned SLOTS = CL_SOFT_SLOTS,
    parameter int unsigned LANES = CL_AXI_DATA_BITS,
    localparam int unsigned Words = CL_N / CL_AXI_DATA_BITS,
    localparam int unsigned WordBits = $clog2(Words)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Sense tap
    input  logic                                           tap_valid_i,
    output logic                                           tap_ready_o,
    input  cl_sense_tap_t                                  tap_i,
    // Ownership from cl_sched
    input  logic                                           claim_valid_i,
    input  cl_soft_claim_t                                 claim_i,
    input  logic                                           release_valid_i,
    input  cl_soft_slot_t                                  release_i,
    output cl_soft_valid_t [ CL_SOFT_SLOTS-1:0]            valid_o,
    output cl_jobref_t     [ CL_SOFT_SLOTS-1:0]            owner_o,
    // Loader reads, data one cycle after the grant
    input  logic                                           rd_req_i,
    output logic                                           rd_gnt_o,
    input  cl_soft_slot_t                                  rd_slot_i,
    input  logic           [      WordBits-1:0]            rd_word_i,
    input  logic           [CL_SOFT_PLANES-1:0]            rd_planes_i,
    output logic                                           rd_valid_o,
    output logic           [CL_SOFT_PLANES-1:0][LANES-1:0] rd_planes_o,
    output logic                                           rd_error_o,
    // Error injection and memory events
    input  cl_inject_t                                     inject_i,
    output logic                                           inject_done_o,
    output cl_mem_events_t                                 mem_corrected_o,
    output cl_mem_events_t                                 mem_uncorrected_o
);

  localparam int unsigned Slots = SLOTS;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned Planes = CL_SOFT_PLANES;
  localparam int unsigned Senses = CL_SOFT_SENSES;
  localparam int unsigned HalfBits = CL_SENSE_DATA_BITS;
  localparam int unsigned PlaneBits = $clog2(Planes);
  localparam int unsigned SenseBits = $clog2(Senses);
  localparam int unsigned Latency = 2;

  typedef logic [PlaneBits-1:0] plane_t;
  typedef logic [SenseBits-1:0] sense_t;
  typedef logic [WordBits-1:0] word_t;

  // Bits of a word that the RAMs keep
  typedef logic [LANES-1:0] lanes_t;

  // Slot of the planes. A layout build with fewer than CL_SOFT_SLOTS slots
  // keeps the low slot numbers only.
  typedef logic [SlotBits-1:0] slot_index_t;

  // One word on its way to the RAM
  typedef struct packed {
    slot_index_t slot;
    plane_t      plane;
    word_t       word;
    cl_jobref_t  owner;
    logic        merge;
    lanes_t      data;
  } word_entry_t;

  // Ownership and per-sense state
  logic           [   Slots-1:0] claimed_q;
  cl_jobref_t     [   Slots-1:0] owner_q;
  cl_soft_valid_t [   Slots-1:0] valid_q;
  cl_soft_valid_t [   Slots-1:0] begun_q;

  // Tap decode
  slot_index_t                   tap_slot;
  sense_t                        tap_sense;
  sense_t                        tap_partner;
  plane_t                        tap_plane;
  word_t                         tap_word;
  logic                          tap_odd;
  logic                          tap_soft;
  logic                          tap_owned;
  logic                          tap_fire;
  logic                          tap_data;
  logic                          tap_end_good;
  logic                          tap_pair;
  logic                          tap_read;
  logic                          expect_odd_q;
  logic           [HalfBits-1:0] low_q;

  assign tap_slot = slot_index_t'(tap_i.soft_slot);
  assign tap_soft = (tap_i.role >= CL_ROLE_SOFT_BASE)
                 && (tap_i.role < CL_ROLE_SOFT_BASE + cl_role_t'(Senses));
  assign tap_sense = tap_soft ? sense_t'(tap_i.role - CL_ROLE_SOFT_BASE) : '0;
  assign tap_word = word_t'(tap_i.beat >> 1);
  assign tap_odd = tap_i.beat[0];
  assign tap_owned = claimed_q[tap_slot] && (owner_q[tap_slot] == tap_i.owner);

  // Senses 0 (center), 1 and 2 (-1, +1), 3 and 4 (-2, +2)
  always_comb begin
    tap_plane   = '0;
    tap_partner = tap_sense;
    unique case (tap_sense)
      3'd1: begin
        tap_plane   = plane_t'(1);
        tap_partner = 3'd2;
      end
      3'd2: begin
        tap_plane   = plane_t'(1);
        tap_partner = 3'd1;
      end
      3'd3: begin
        tap_plane   = plane_t'(2);
        tap_partner = 3'd4;
      end
      3'd4: begin
        tap_plane   = plane_t'(2);
        tap_partner = 3'd3;
      end
      default: ;
    endcase
  end

  // Beats of taps that are not ours, or whose owner no longer holds the
  // slot, are taken and dropped.
  assign tap_fire = tap_valid_i && tap_ready_o;
  assign tap_data = tap_fire && tap_soft && tap_owned && tap_i.data_valid;
  assign tap_end_good = tap_fire && tap_soft && tap_owned && tap_i.last && tap_i.ok;
  assign tap_pair = tap_data && tap_odd && expect_odd_q;

  // Word pipeline: odd beat (read for a merge), stage 1, stage 2 (XOR and
  // write)
  logic                                            s1_valid_q;
  word_entry_t                                     s1_q;
  logic                                            s2_valid_q;
  word_entry_t                                     s2_q;
  logic                                            tap_merge;
  logic        [Slots-1:0]                         flush;
  logic                                            s2_write;

  // A word merges only if the first sense of its plane wrote it. A first
  // sense that failed in mid-stream leaves the rest of the plane unwritten,
  // and reading those words would count their random check bits as errors.
  logic        [Slots-1:0][Planes-1:0][WordBits:0] filled_q;

  assign tap_merge = (tap_sense != tap_partner) && begun_q[tap_slot][tap_partner]
                   && ({1'b0, tap_word} < filled_q[tap_slot][tap_plane]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (flush[s]) begin
          filled_q[s] <= '0;
        end else if (tap_pair && !tap_merge && (tap_slot == slot_index_t'(s))) begin
          filled_q[s][tap_plane] <= {1'b0, tap_word} + 1'b1;
        end
      end
    end
  end
  assign tap_read = tap_pair && tap_merge;

  // Writes have their own port, so the tap is never held back
  assign tap_ready_o = 1'b1;

  // A claim or release drops the words still on their way to that slot, so
  // a stale owner never writes a plane of the next one.
  for (genvar s = 0; s < Slots; s++) begin : g_flush
    assign flush[s] = (claim_valid_i && (claim_i.slot == cl_soft_slot_t'(s)))
                   || (release_valid_i && (release_i == cl_soft_slot_t'(s)));
  end

  assign s2_write = s2_valid_q && !flush[s2_q.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_odd_q <= 1'b0;
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
    end else begin
      if (tap_data) expect_odd_q <= !tap_odd;
      s1_valid_q <= tap_pair && !flush[tap_slot];
      s2_valid_q <= s1_valid_q && !flush[s1_q.slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_data && !tap_odd) low_q <= tap_i.data;
    if (tap_pair) begin
      s1_q.slot  <= tap_slot;
      s1_q.plane <= tap_plane;
      s1_q.word  <= tap_word;
      s1_q.owner <= tap_i.owner;
      s1_q.merge <= tap_merge;
      s1_q.data  <= lanes_t'(cl_lanes_of_beat(LANES, {tap_i.data, low_q}));
    end
    if (s1_valid_q) s2_q <= s1_q;
  end

  // Loader reads wait for a cycle in which the tap leaves the slot alone
  slot_index_t               rd_slot;
  logic                      rd_blocked;
  logic        [Latency-1:0] rd_issued_q;
  slot_index_t               rd_slot_q   [Latency];
  logic        [ Planes-1:0] rd_planes_q [Latency];

  assign rd_slot = slot_index_t'(rd_slot_i);
  assign rd_blocked = tap_read && (tap_slot == rd_slot);
  assign rd_gnt_o = rd_req_i && !rd_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_issued_q <= '0;
    end else begin
      rd_issued_q <= {rd_issued_q[0], rd_gnt_o};
    end
  end

  always_ff @(posedge clk_i) begin
    rd_slot_q[0]   <= rd_slot;
    rd_planes_q[0] <= rd_planes_i;
    rd_slot_q[1]   <= rd_slot_q[0];
    rd_planes_q[1] <= rd_planes_q[0];
  end

  // Injection takes the next plane write. The report leaves from a register
  // a cycle after that write, and cl_regs disarms only at the end of the
  // report cycle, so we keep the write in the report cycle from taking the
  // same request again.
  logic       inject;
  logic       inject_done_q;
  logic [1:0] inject_bits;

  assign inject = s2_write && inject_i.armed && (inject_i.mem == CL_MEM_SOFT) && !inject_done_q;
  assign inject_bits = inject ? {inject_i.double_bit, 1'b1} : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_done_q <= 1'b0;
    end else begin
      inject_done_q <= inject;
    end
  end

  assign inject_done_o = inject_done_q;

  // The slots are not per engine and take the next write
  logic unused_inject;
  assign unused_inject = ^{inject_i.engine, inject_i.at_iter, inject_i.iter};

  // Plane RAMs
  lanes_t [Slots-1:0][Planes-1:0] ram_rdata;
  logic   [Slots-1:0][Planes-1:0] ram_corrected;
  logic   [Slots-1:0][Planes-1:0] ram_uncorrected;
  lanes_t                         s2_old;

  assign s2_old = s2_q.merge ? ram_rdata[s2_q.slot][s2_q.plane] : '0;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    for (genvar p = 0; p < Planes; p++) begin : g_plane
      logic tap_hit;
      logic write_hit;
      logic load_hit;

      assign tap_hit = tap_read && (tap_slot == slot_index_t'(s)) && (tap_plane == plane_t'(p));
      assign write_hit = s2_write && (s2_q.slot == slot_index_t'(s)) && (s2_q.plane == plane_t'(p));
      assign load_hit = rd_gnt_o && (rd_slot == slot_index_t'(s)) && rd_planes_i[p];

      cl_ram_ecc_1r1w #(
          .DEPTH(Words),
          .WIDTH(LANES)
      ) u_ram (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .re_i         (tap_hit || load_hit),
          .raddr_i      (tap_hit ? tap_word : rd_word_i),
          .rdata_o      (ram_rdata[s][p]),
          .we_i         (write_hit),
          .waddr_i      (s2_q.word),
          .wdata_i      (s2_q.data ^ s2_old),
          .inject_i     (write_hit ? inject_bits : 2'b00),
          .corrected_o  (ram_corrected[s][p]),
          .uncorrected_o(ram_uncorrected[s][p])
      );

      `CL_ASSERT(cl_soft_slots_one_reader, !(tap_hit && load_hit))
    end
  end

  // Check results of the merge reads and the loader reads
  logic             merge_land;
  logic             merge_corrected;
  logic             merge_uncorrected;
  logic             load_land;
  logic             load_corrected;
  logic             load_uncorrected;
  logic [Slots-1:0] poisoned_q;
  logic             corrected_q;
  logic             uncorrected_q;

  assign merge_land = s2_valid_q && s2_q.merge;
  assign merge_corrected = merge_land && ram_corrected[s2_q.slot][s2_q.plane];
  assign merge_uncorrected = merge_land && ram_uncorrected[s2_q.slot][s2_q.plane];
  assign load_land = rd_issued_q[Latency-1];
  assign load_corrected = load_land
                        && ((ram_corrected[rd_slot_q[Latency-1]] & rd_planes_q[Latency-1]) != '0);
  assign load_uncorrected = load_land
                          && ((ram_uncorrected[rd_slot_q[Latency-1]] & rd_planes_q[Latency-1]) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poisoned_q <= '0;
      corrected_q <= 1'b0;
      uncorrected_q <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (claim_valid_i && (claim_i.slot == cl_soft_slot_t'(s))) begin
          poisoned_q[s] <= 1'b0;
        end else if (merge_uncorrected && s2_write && (s2_q.slot == slot_index_t'(s))) begin
          poisoned_q[s] <= 1'b1;
        end
      end
      corrected_q   <= merge_corrected || load_corrected;
      uncorrected_q <= merge_uncorrected || load_uncorrected;
    end
  end

  always_comb begin
    mem_corrected_o = '0;
    mem_uncorrected_o = '0;
    mem_corrected_o[CL_MEM_SOFT][0] = corrected_q;
    mem_uncorrected_o[CL_MEM_SOFT][0] = uncorrected_q;
  end

  assign rd_valid_o  = load_land;
  assign rd_planes_o = ram_rdata[rd_slot_q[Latency-1]];
  assign rd_error_o  = load_uncorrected || poisoned_q[rd_slot_q[Latency-1]];

  // Ownership
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
      owner_q   <= '0;
      valid_q   <= '0;
      begun_q   <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (claim_valid_i && (claim_i.slot == cl_soft_slot_t'(s))) begin
          claimed_q[s] <= 1'b1;
          owner_q[s]   <= claim_i.owner;
          valid_q[s]   <= '0;
          begun_q[s]   <= '0;
        end else if (release_valid_i && (release_i == cl_soft_slot_t'(s))) begin
          claimed_q[s] <= 1'b0;
          valid_q[s]   <= '0;
          begun_q[s]   <= '0;
        end else if (tap_slot == slot_index_t'(s)) begin
          if (tap_data) begun_q[s][tap_sense] <= 1'b1;
          if (tap_end_good) valid_q[s][tap_sense] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    valid_o = '0;
    owner_o = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      valid_o[s] = valid_q[s];
      owner_o[s] = owner_q[s];
    end
  end

  // Checks
  logic        [WordBits-1:0] low_word_q;
  logic                       wrote_q;
  slot_index_t                wrote_slot_q;
  logic                       inject_spent_q;

  always_ff @(posedge clk_i) begin
    if (tap_data && !tap_odd) low_word_q <= tap_word;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrote_q <= 1'b0;
      wrote_slot_q <= '0;
    end else begin
      wrote_q <= s2_write;
      wrote_slot_q <= s2_q.slot;
    end
  end

  // A request that took its write stays spent until cl_regs shows armed low,
  // which it does after the disarm and for a cycle after every new request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_spent_q <= 1'b0;
    end else if (inject) begin
      inject_spent_q <= 1'b1;
    end else if (!inject_i.armed) begin
      inject_spent_q <= 1'b0;
    end
  end

  `CL_ASSERT_KNOWN(cl_soft_slots_tap_valid_known, tap_valid_i)
  `CL_ASSERT_KNOWN(cl_soft_slots_claim_known, {claim_valid_i, release_valid_i})
  `CL_ASSERT_STABLE(cl_soft_slots_tap_stable, tap_valid_i, tap_ready_o, tap_i)
  `CL_ASSERT(
      cl_soft_slots_one_owner,
      claim_valid_i |-> (!claimed_q[slot_index_t'(claim_i.slot)] || (owner_q[slot_index_t'(claim_i.slot)] == claim_i.owner)))
  `CL_ASSERT(cl_soft_slots_release_held, release_valid_i |-> claimed_q[slot_index_t'(release_i)])
  `CL_ASSERT(cl_soft_slots_claim_or_release,
             !(claim_valid_i && release_valid_i && (claim_i.slot == release_i)))
  `CL_ASSERT(cl_soft_slots_beat_range,
             (tap_valid_i && tap_i.data_valid) |-> (32'(tap_i.beat) < CL_SENSE_BEATS))
  `CL_ASSERT(cl_soft_slots_sense_once,
             (tap_data && (tap_i.beat == '0)) |-> !begun_q[tap_slot][tap_sense])
  `CL_ASSERT(cl_soft_slots_pair_order,
             (tap_data && tap_odd) |-> (expect_odd_q && (low_word_q == tap_word)))
  `CL_ASSERT(cl_soft_slots_owner_write,
             s2_write |-> (claimed_q[s2_q.slot] && (owner_q[s2_q.slot] == s2_q.owner)))
  // A loader read never meets a word on its way in, including the write that
  // the RAM wrapper holds for one cycle
  `CL_ASSERT(
      cl_soft_slots_read_settled,
      rd_gnt_o |-> !((s1_valid_q && (s1_q.slot == rd_slot)) || (s2_valid_q && (s2_q.slot == rd_slot)) || (wrote_q && (wrote_slot_q == rd_slot))))
  `CL_ASSERT(cl_soft_slots_read_planes, rd_req_i |-> rd_planes_i[0])
  `CL_ASSERT(cl_soft_slots_valid_owned, (valid_q & ~begun_q) == '0)
  `CL_ASSERT(cl_soft_slots_inject_once, inject |-> !inject_spent_q)
  `CL_ASSERT(cl_soft_slots_inject_report, inject_done_o == $past(inject))
  `CL_ASSERT_INIT(cl_soft_slots_words, Words * CL_AXI_DATA_BITS == CL_N)
  `CL_ASSERT_INIT(cl_soft_slots_beats, 2 * HalfBits == CL_AXI_DATA_BITS)
  `CL_ASSERT_INIT(cl_soft_slots_count,
                  (Slots >= 2) && (Slots <= CL_SOFT_SLOTS) && ((1 << SlotBits) == Slots))

endmodule
