// Soft slot pool: the free slots and the lowest one a waiting job gets next
//
// Claims and releases reach cl_soft a cycle later, through registers, to
// keep the step stage off the output ports. The pool sees them at once, and a
// released slot is claimed again at the earliest two cycles after its
// release, so cl_soft still sees them in order.
`include "cl_assert.svh"

module cl_sched_soft
  import cl_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    output logic           available_o,
    output cl_soft_slot_t  pick_o,
    input  logic           take_i,
    input  logic           return_valid_i,
    input  cl_soft_slot_t  return_i,
    input  logic           claim_valid_i,
    input  cl_soft_claim_t claim_i,
    input  logic           release_valid_i,
    input  cl_soft_slot_t  release_i,
    output logic           claim_valid_o,
    output cl_soft_claim_t claim_o,
    output logic           release_valid_o,
    output cl_soft_slot_t  release_o
);

  logic [CL_SOFT_SLOTS-1:0] free_q;

  always_comb begin
    pick_o = '0;
    for (int i = CL_SOFT_SLOTS - 1; i >= 0; i--) begin
      if (free_q[i]) pick_o = cl_soft_slot_t'(i);
    end
  end

  assign available_o = (free_q != '0);

  // A slot is taken when it is granted, and comes back when the job
  // releases it or did not take the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      if (take_i) free_q[pick_o] <= 1'b0;
      if (return_valid_i) free_q[return_i] <= 1'b1;
      if (release_valid_i) free_q[release_i] <= 1'b1;
    end
  end

  // Claims and releases to cl_soft
  logic           claim_valid_q;
  cl_soft_claim_t claim_q;
  logic           release_valid_q;
  cl_soft_slot_t  release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_valid_q <= 1'b0;
      claim_q <= '0;
      release_valid_q <= 1'b0;
      release_q <= '0;
    end else begin
      claim_valid_q   <= claim_valid_i;
      release_valid_q <= release_valid_i;
      if (claim_valid_i) claim_q <= claim_i;
      if (release_valid_i) release_q <= release_i;
    end
  end

  assign claim_valid_o = claim_valid_q;
  assign claim_o = claim_q;
  assign release_valid_o = release_valid_q;
  assign release_o = release_q;

  `CL_ASSERT(cl_sched_soft_take_free, take_i |-> available_o)
  `CL_ASSERT(cl_sched_soft_return_taken, return_valid_i |-> !free_q[return_i])
  `CL_ASSERT(cl_sched_soft_release_taken, release_valid_i |-> !free_q[release_i])
  `CL_ASSERT(cl_sched_soft_claim_taken, claim_valid_i |-> !free_q[claim_i.slot])
  `CL_ASSERT(cl_sched_soft_return_release_apart,
             (return_valid_i && release_valid_i) |-> (return_i != release_i))
  `CL_ASSERT(cl_sched_soft_take_return_apart, (take_i && return_valid_i) |-> (pick_o != return_i))

`ifndef CL_NO_ASSERT
  // Owner of each slot as the claims and releases give it
  logic       [CL_SOFT_SLOTS-1:0] owned_q;
  cl_jobref_t [CL_SOFT_SLOTS-1:0] owner_q;
  logic       [CL_SOFT_SLOTS-1:0] same_job;

  always_comb begin
    for (int unsigned i = 0; i < CL_SOFT_SLOTS; i++) begin
      same_job[i] = owned_q[i] && (owner_q[i].job == claim_i.owner.job);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      owner_q <= '0;
    end else begin
      if (claim_valid_i) begin
        owned_q[claim_i.slot] <= 1'b1;
        owner_q[claim_i.slot] <= claim_i.owner;
      end
      if (release_valid_i) owned_q[release_i] <= 1'b0;
    end
  end

  `CL_ASSERT(cl_sched_soft_claim_unowned, claim_valid_i |-> !owned_q[claim_i.slot])
  `CL_ASSERT(cl_sched_soft_one_slot_per_job, claim_valid_i |-> (same_job == '0))
  `CL_ASSERT(cl_sched_soft_release_owned, release_valid_i |-> owned_q[release_i])
  `CL_ASSERT(cl_sched_soft_free_not_owned, (free_q & owned_q) == '0)
`endif

endmodule
