// Per-job sense state: generation, awaited roles, outstanding count and staging slots
//
// A sense is awaited from its issue until the first beat of its response, or
// until an abort withdraws it before it is requested. The ingest claims a
// response by its tag, which hits only when the job's generation matches and
// the role is awaited. Reads to be decoded and XOR member reads take one of
// slots 0 to 6 at issue, given back only by the scheduler, and a member's
// slot is found again by its role. Every other sense is staged into slot 7,
// the job's scratch slot, which is never decoded.
`include "cl_assert.svh"

module cl_sense_jobs
  import cl_pkg::*;
#(
    parameter int unsigned JOBS = CL_JOBS
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          issue_valid_i,
    input  cl_tag_t       issue_tag_i,
    input  logic          issue_staged_i,
    input  cl_slot_t      issue_slot_i,
    input  logic          issue_soft_i,
    input  cl_soft_slot_t issue_soft_slot_i,
    input  logic          hold_valid_i,
    input  cl_job_t       hold_job_i,
    input  cl_slot_t      hold_slot_i,
    input  cl_job_t       slot_job_i,
    output logic          slot_available_o,
    output cl_slot_t      slot_o,
    input  logic          claim_valid_i,
    input  cl_tag_t       claim_tag_i,
    output logic          claim_hit_o,
    output cl_slot_t      claim_slot_o,
    output cl_soft_slot_t claim_soft_slot_o,
    input  logic          withdraw_valid_i,
    input  cl_tag_t       withdraw_tag_i,
    input  logic          slot_free_valid_i,
    input  cl_slot_free_t slot_free_i
);

  localparam int unsigned Roles = 1 << CL_ROLE_BITS;
  localparam int unsigned CountBits = $clog2(Roles + 1);
  localparam cl_slot_t ScratchSlot = cl_slot_t'(CL_SLOTS_PER_JOB - 1);
  localparam int unsigned Staged = CL_SLOTS_PER_JOB - 1;
  localparam int unsigned JobBits = $clog2(JOBS);

  function automatic logic is_member(cl_role_t role);
    return role >= CL_ROLE_XOR_BASE;
  endfunction

  typedef logic [CL_SLOTS_PER_JOB-1:0] slot_mask_t;
  typedef logic [JobBits-1:0] job_index_t;

  cl_gen_t       [JOBS-1:0]                gen_q;
  logic          [JOBS-1:0][    Roles-1:0] awaited_q;
  logic          [JOBS-1:0][CountBits-1:0] count_q;
  slot_mask_t    [JOBS-1:0]                slots_q;
  cl_slot_t      [JOBS-1:0]                read_slot_q;
  cl_soft_slot_t [JOBS-1:0]                soft_slot_q;
  cl_role_t      [JOBS-1:0][   Staged-1:0] slot_role_q;

  // Row of each job named at the ports. A table of fewer than CL_JOBS rows,
  // built for layout, keeps the low job numbers only.
  job_index_t                              issue_row;
  job_index_t                              hold_row;
  job_index_t                              slot_row;
  job_index_t                              claim_row;
  job_index_t                              withdraw_row;
  job_index_t                              free_row;

  assign issue_row = job_index_t'(issue_tag_i.job);
  assign hold_row = job_index_t'(hold_job_i);
  assign slot_row = job_index_t'(slot_job_i);
  assign claim_row = job_index_t'(claim_tag_i.job);
  assign withdraw_row = job_index_t'(withdraw_tag_i.job);
  assign free_row = job_index_t'(slot_free_i.job);

  slot_mask_t job_slots;
  slot_mask_t free_slots;
  logic       claim;
  cl_slot_t   member_slot;

  // Lowest free slot of the job, the scratch slot never taken
  assign job_slots = slots_q[slot_row];
  assign free_slots = ~job_slots & ~(slot_mask_t'(1) << ScratchSlot);
  assign slot_available_o = (free_slots != '0);

  always_comb begin
    slot_o = '0;
    for (int i = CL_SLOTS_PER_JOB - 1; i >= 0; i--) begin
      if (free_slots[i]) slot_o = cl_slot_t'(i);
    end
  end

  // Slot of an XOR member read, among the job's taken slots
  function automatic cl_slot_t member_slot_of(job_index_t job, cl_role_t role);
    cl_slot_t slot;
    slot = ScratchSlot;
    for (int s = Staged - 1; s >= 0; s--) begin
      if (slots_q[job][s] && (slot_role_q[job][s] == role)) slot = cl_slot_t'(s);
    end
    return slot;
  endfunction

  assign member_slot = member_slot_of(claim_row, claim_tag_i.role);

  // Response claim
  assign claim_hit_o = awaited_q[claim_row][claim_tag_i.role]
      && (gen_q[claim_row] == claim_tag_i.gen);
  assign claim_slot_o = (claim_tag_i.role == CL_ROLE_READ) ? read_slot_q[claim_row] : is_member(
      claim_tag_i.role
  ) ? member_slot : ScratchSlot;
  assign claim_soft_slot_o = soft_slot_q[claim_row];
  assign claim = claim_valid_i && claim_hit_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      awaited_q <= '0;
      count_q <= '0;
      slots_q <= '0;
      read_slot_q <= '0;
      soft_slot_q <= '0;
      slot_role_q <= '0;
    end else begin
      if (issue_valid_i) begin
        gen_q[issue_row] <= issue_tag_i.gen;
        awaited_q[issue_row][issue_tag_i.role] <= 1'b1;
        if (issue_staged_i) begin
          slots_q[issue_row][issue_slot_i] <= 1'b1;
          slot_role_q[issue_row][issue_slot_i] <= issue_tag_i.role;
          if (issue_tag_i.role == CL_ROLE_READ) read_slot_q[issue_row] <= issue_slot_i;
        end
        if (issue_soft_i) begin
          soft_slot_q[issue_row] <= issue_soft_slot_i;
        end
      end

      // A withdrawn read keeps its slot until the scheduler frees it
      if (hold_valid_i) begin
        slots_q[hold_row][hold_slot_i] <= 1'b1;
        slot_role_q[hold_row][hold_slot_i] <= CL_ROLE_READ;
      end
      if (claim) begin
        awaited_q[claim_row][claim_tag_i.role] <= 1'b0;
      end
      if (withdraw_valid_i) begin
        awaited_q[withdraw_row][withdraw_tag_i.role] <= 1'b0;
      end

      // Issue, claim and withdrawal may count the same job in one cycle
      for (int unsigned j = 0; j < JOBS; j++) begin
        count_q[j] <= count_q[j]
            + CountBits'(issue_valid_i && (issue_row == job_index_t'(j)))
            - CountBits'(claim && (claim_row == job_index_t'(j)))
            - CountBits'(withdraw_valid_i && (withdraw_row == job_index_t'(j)));
      end

      if (slot_free_valid_i) begin
        slots_q[free_row][slot_free_i.slot] <= 1'b0;
      end
    end
  end

  // Slots and counts
  // verilog_format: off
  `CL_ASSERT(cl_sense_jobs_slot_not_taken,
             (issue_valid_i && issue_staged_i) |-> !slots_q[issue_row][issue_slot_i])
  `CL_ASSERT(cl_sense_jobs_slot_free_taken,
             slot_free_valid_i |-> slots_q[free_row][slot_free_i.slot])
  `CL_ASSERT(cl_sense_jobs_slot_not_freed_at_issue,
             (issue_valid_i && issue_staged_i && slot_free_valid_i)
             |-> ((issue_tag_i.job != slot_free_i.job) || (issue_slot_i != slot_free_i.slot)))
  `CL_ASSERT(cl_sense_jobs_role_not_awaited,
             issue_valid_i |-> !awaited_q[issue_row][issue_tag_i.role])
  `CL_ASSERT(cl_sense_jobs_generation_held,
             (issue_valid_i && (count_q[issue_row] != '0))
             |-> (gen_q[issue_row] == issue_tag_i.gen))
  `CL_ASSERT(cl_sense_jobs_count_no_underflow, claim |-> (count_q[claim_row] != '0))
  `CL_ASSERT(cl_sense_jobs_count_withdraw_no_underflow,
             withdraw_valid_i |-> (count_q[withdraw_row]
                                   > CountBits'(claim && (claim_row == withdraw_row))))
  `CL_ASSERT(cl_sense_jobs_count_no_overflow,
             issue_valid_i |-> (count_q[issue_row] != CountBits'(Roles)))
  `CL_ASSERT(cl_sense_jobs_count_matches,
             claim_valid_i
             |-> ((count_q[claim_row] == '0) == (awaited_q[claim_row] == '0)))
  `CL_ASSERT(cl_sense_jobs_issue_known, issue_valid_i |-> !$isunknown(issue_tag_i))
  `CL_ASSERT(cl_sense_jobs_scratch_not_taken,
             (issue_valid_i && issue_staged_i) |-> (issue_slot_i != ScratchSlot))
  `CL_ASSERT(cl_sense_jobs_scratch_not_freed,
             slot_free_valid_i |-> (slot_free_i.slot != ScratchSlot))
  `CL_ASSERT(cl_sense_jobs_staged_reads_only,
             (issue_valid_i && issue_staged_i)
             |-> ((issue_tag_i.role == CL_ROLE_READ) || is_member(issue_tag_i.role)))
  `CL_ASSERT(cl_sense_jobs_hold_free, hold_valid_i |-> !slots_q[hold_row][hold_slot_i])
  `CL_ASSERT(cl_sense_jobs_hold_alone, hold_valid_i |-> !issue_valid_i)
  `CL_ASSERT(cl_sense_jobs_hold_not_scratch, hold_valid_i |-> (hold_slot_i != ScratchSlot))
  `CL_ASSERT(cl_sense_jobs_withdraw_awaited,
             withdraw_valid_i |-> (awaited_q[withdraw_row][withdraw_tag_i.role]
                                   && (gen_q[withdraw_row] == withdraw_tag_i.gen)))
  `CL_ASSERT(cl_sense_jobs_withdraw_not_claimed,
             (withdraw_valid_i && claim)
             |-> ((withdraw_tag_i.job != claim_tag_i.job) || (withdraw_tag_i.role != claim_tag_i.role)))
  // Each member of a job is in at most one taken slot
  `CL_ASSERT(cl_sense_jobs_member_once,
             (issue_valid_i && issue_staged_i && is_member(issue_tag_i.role))
             |-> (member_slot_of(issue_row, issue_tag_i.role) == ScratchSlot))
  // The soft slot is kept per job, so every outstanding soft sense of a job shares it
  `CL_ASSERT(cl_sense_jobs_soft_slot_held,
             (issue_valid_i && issue_soft_i && (count_q[issue_row] != '0)
              && (awaited_q[issue_row][CL_ROLE_SOFT_PLUS2:CL_ROLE_SOFT_CENTER] != '0))
             |-> (soft_slot_q[issue_row] == issue_soft_slot_i))
  // verilog_format: on
  `CL_ASSERT_INIT(cl_sense_jobs_rows, (JOBS >= 2) && (JOBS <= CL_JOBS) && ((1 << JobBits) == JOBS))

endmodule
