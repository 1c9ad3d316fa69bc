// Ownership of the cl_soft_slots slots: one owner, writes only from it, and
// no valid sense in a released slot
`include "fv_assert.svh"

module fv_soft_slots
  import cl_pkg::*;
#(
    localparam int unsigned Words = CL_N / CL_AXI_DATA_BITS,
    localparam int unsigned WordBits = $clog2(Words)
) (
    input logic                                clk_i,
    input logic                                tap_valid_i,
    input cl_sense_tap_t                       tap_i,
    input logic                                claim_valid_i,
    input cl_soft_claim_t                      claim_i,
    input logic                                release_valid_i,
    input cl_soft_slot_t                       release_i,
    input logic                                rd_req_i,
    input cl_soft_slot_t                       rd_slot_i,
    input logic           [      WordBits-1:0] rd_word_i,
    input logic           [CL_SOFT_PLANES-1:0] rd_planes_i
);

  localparam int unsigned Slots = CL_SOFT_SLOTS;
  localparam int unsigned Planes = CL_SOFT_PLANES;
  localparam int unsigned Senses = CL_SOFT_SENSES;

  logic rst_ni;

  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(1'b0),
      .rst_no   (rst_ni)
  );

  logic                        tap_ready;
  cl_soft_valid_t [ Slots-1:0] valid;
  cl_jobref_t     [ Slots-1:0] owner;
  logic                        rd_gnt;
  logic                        rd_valid;
  cl_beat_t       [Planes-1:0] rd_planes;
  logic                        rd_error;
  logic                        inject_done;
  cl_mem_events_t              mem_corrected;
  cl_mem_events_t              mem_uncorrected;

  // cl_sched claims a slot that is free or already the claimer's, releases
  // only a claimed slot, and never claims and releases one slot together
  logic           [ Slots-1:0] claimed_q;
  cl_jobref_t     [ Slots-1:0] owner_q;
  logic                        claim;
  logic                        release_ok;

  assign claim = claim_valid_i
      && (!claimed_q[claim_i.slot] || (owner_q[claim_i.slot] == claim_i.owner));
  assign release_ok = release_valid_i && claimed_q[release_i]
      && !(claim && (claim_i.slot == release_i));

  cl_soft_slots u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tap_valid_i      (tap_valid_i),
      .tap_ready_o      (tap_ready),
      .tap_i            (tap_i),
      .claim_valid_i    (claim),
      .claim_i          (claim_i),
      .release_valid_i  (release_ok),
      .release_i        (release_i),
      .valid_o          (valid),
      .owner_o          (owner),
      .rd_req_i         (rd_req_i),
      .rd_gnt_o         (rd_gnt),
      .rd_slot_i        (rd_slot_i),
      .rd_word_i        (rd_word_i),
      .rd_planes_i      (rd_planes_i),
      .rd_valid_o       (rd_valid),
      .rd_planes_o      (rd_planes),
      .rd_error_o       (rd_error),
      .inject_i         ('0),
      .inject_done_o    (inject_done),
      .mem_corrected_o  (mem_corrected),
      .mem_uncorrected_o(mem_uncorrected)
  );

  // Per slot: a claim or release of it this cycle, an odd data beat of its
  // owner two and one cycles ago with no claim or release since, and a good
  // last tap of its owner for each sense in the previous cycle
  logic           [ Slots-1:0] touch;
  logic           [ Slots-1:0] owned_pair;
  logic           [ Slots-1:0] pair_1q;
  logic           [ Slots-1:0] pair_2q;
  cl_soft_valid_t [ Slots-1:0] good_end;
  cl_soft_valid_t [ Slots-1:0] good_end_q;
  cl_soft_valid_t [ Slots-1:0] valid_q;
  logic           [ Slots-1:0] write;
  logic                        tap_soft;
  logic                        tap_owned;
  logic           [Senses-1:0] tap_sense;

  assign tap_soft = (tap_i.role >= CL_ROLE_SOFT_BASE)
      && (tap_i.role < CL_ROLE_SOFT_BASE + cl_role_t'(Senses));
  assign tap_owned = tap_valid_i && tap_soft && claimed_q[tap_i.soft_slot]
      && (owner_q[tap_i.soft_slot] == tap_i.owner);
  assign tap_sense = tap_soft ? Senses'(1) << (tap_i.role - CL_ROLE_SOFT_BASE) : '0;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic [Planes-1:0] plane_write;

    for (genvar p = 0; p < Planes; p++) begin : g_plane
      assign plane_write[p] = u_slots.g_slot[s].g_plane[p].u_ram.we_i;
    end

    assign write[s] = |plane_write;
    assign touch[s] = (claim && (claim_i.slot == cl_soft_slot_t'(s)))
        || (release_ok && (release_i == cl_soft_slot_t'(s)));
    assign owned_pair[s] = tap_owned && (tap_i.soft_slot == cl_soft_slot_t'(s))
        && tap_i.data_valid && tap_i.beat[0];
    assign good_end[s] = (tap_owned && (tap_i.soft_slot == cl_soft_slot_t'(s)) && tap_i.last
                          && tap_i.ok && !touch[s]) ? tap_sense : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      claimed_q <= '0;
      owner_q <= '0;
      pair_1q <= '0;
      pair_2q <= '0;
      good_end_q <= '0;
      valid_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (claim && (claim_i.slot == cl_soft_slot_t'(s))) begin
          claimed_q[s] <= 1'b1;
          owner_q[s]   <= claim_i.owner;
        end else if (release_ok && (release_i == cl_soft_slot_t'(s))) begin
          claimed_q[s] <= 1'b0;
        end
      end
      pair_1q <= owned_pair & ~touch;
      pair_2q <= pair_1q & ~touch;
      good_end_q <= good_end;
      valid_q <= valid;
    end
  end

  logic one_owner;
  logic owner_writes;
  logic released_empty;
  logic valid_from_owner;

  always_comb begin
    one_owner = 1'b1;
    owner_writes = 1'b1;
    released_empty = 1'b1;
    valid_from_owner = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      if (claimed_q[s] && (owner[s] != owner_q[s])) one_owner = 1'b0;
      if (write[s] && !(pair_2q[s] && !touch[s])) owner_writes = 1'b0;
      if (!claimed_q[s] && (valid[s] != '0)) released_empty = 1'b0;
      if ((valid[s] & ~valid_q[s] & ~good_end_q[s]) != '0) valid_from_owner = 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (one_owner);
      assert (owner_writes);
      assert (released_empty);
      assert (valid_from_owner);
      // Induction strengthening: the slot state and the words on their way
      assert (u_slots.claimed_q == claimed_q);
      for (int s = 0; s < Slots; s++) begin
        if (u_slots.s1_valid_q && (u_slots.s1_q.slot == cl_soft_slot_t'(s))) begin
          assert (pair_1q[s]);
        end
        if (u_slots.s2_valid_q && (u_slots.s2_q.slot == cl_soft_slot_t'(s))) begin
          assert (pair_2q[s]);
        end
      end
    end
  end
`else
  `FV_ASSERT(fv_soft_slots_one_owner, one_owner)
  `FV_ASSERT(fv_soft_slots_owner_writes, owner_writes)
  `FV_ASSERT(fv_soft_slots_released_empty, released_empty)
  `FV_ASSERT(fv_soft_slots_valid_from_owner, valid_from_owner)
`endif

  wire unused_outputs;
  assign unused_outputs = ^{tap_ready, rd_gnt, rd_valid, rd_planes, rd_error, inject_done,
                            mem_corrected, mem_uncorrected};

endmodule
