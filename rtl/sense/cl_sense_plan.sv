// Sense plan: turns a sense command into its sense requests
//
// A retry read at walk position n uses retry table entry (h + n) mod length,
// where h is the history entry read when the walk starts and kept per job for
// the later positions. The command passes four stages: history lookup, entry
// arithmetic, retry table lookup and issue. The issue stage expands a valley
// sweep or soft command into one request per cycle, each with its own role
// and offsets, and a read to be decoded takes a free staging slot of its job.
// A command of an aborted job carries a kill mark, and each of its senses
// leaves the issue stage as withdrawn, a staged one with its slot.
`include "cl_assert.svh"

module cl_sense_plan
  import cl_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_cfg_t                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    cmd_valid_i,
    output logic                                    cmd_ready_o,
    input  cl_sense_cmd_t                           cmd_i,
    input  logic                                    cmd_kill_i,
    output logic                                    lookup_valid_o,
    input  logic                                    lookup_ready_i,
    output logic          [      CL_GROUP_BITS-1:0] lookup_group_o,
    output cl_page_type_e                           lookup_page_type_o,
    input  logic          [CL_RETRY_INDEX_BITS-1:0] lookup_entry_i,
    output logic                                    retry_rd_en_o,
    output cl_page_type_e                           retry_rd_page_type_o,
    output logic          [CL_RETRY_INDEX_BITS-1:0] retry_rd_entry_o,
    input  cl_offsets_t                             retry_rd_offsets_i,
    output cl_job_t                                 slot_job_o,
    input  logic                                    slot_available_i,
    input  cl_slot_t                                slot_i,
    output logic                                    issue_valid_o,
    input  logic                                    issue_ready_i,
    output cl_sense_req_t                           issue_req_o,
    output logic                                    issue_staged_o,
    output cl_slot_t                                issue_slot_o,
    output logic                                    issue_soft_o,
    output cl_soft_slot_t                           issue_soft_slot_o,
    output logic          [CL_RETRY_INDEX_BITS-1:0] issue_entry_o,
    output cl_offsets_t                             issue_center_o,
    input  logic                                    abort_active_i,
    input  cl_jobref_t                              abort_owner_i,
    output logic                                    withdraw_valid_o,
    input  logic                                    withdraw_ready_i
);

  localparam int unsigned SumBits = 7;
  localparam int unsigned LengthBits = 6;
  localparam int SplitBit = 3;
  localparam int unsigned LowBits = SumBits + 2;
  localparam int unsigned LevelBits = 2;
  localparam int unsigned PositionBits = 3;
  localparam int unsigned MultipleBits = 4;
  localparam int unsigned DeltaBits = CL_OFFSET_BITS + 3;
  localparam int unsigned SumOffsetBits = DeltaBits + 1;
  localparam int unsigned CenterPosition = (CL_SWEEP_POSITIONS - 1) / 2;
  localparam int unsigned SweepSenses2 = 2 * CL_SWEEP_POSITIONS;
  localparam int unsigned SweepSenses3 = 3 * CL_SWEEP_POSITIONS;
  localparam cl_role_t SweepLastRole2 = CL_ROLE_VALLEY_BASE + cl_role_t'(SweepSenses2 - 1);
  localparam cl_role_t SweepLastRole3 = CL_ROLE_VALLEY_BASE + cl_role_t'(SweepSenses3 - 1);
  localparam logic signed [SumOffsetBits-1:0] OffsetMin = -128;
  localparam logic signed [SumOffsetBits-1:0] OffsetMax = 127;

  typedef logic [CL_RETRY_INDEX_BITS-1:0] entry_t;
  typedef logic [CL_LEVELS-1:0] level_mask_t;
  typedef logic [LevelBits-1:0] level_t;
  typedef logic [PositionBits-1:0] position_t;
  typedef logic signed [MultipleBits-1:0] multiple_t;
  typedef logic signed [DeltaBits-1:0] delta_t;
  typedef logic [2:0][LowBits-1:0] multiples_t;

  // Remainder by restoring long division, one compare and subtract per
  // dividend bit, for the four high bits in stage B. Stage C finishes the low
  // three bits at once, by picking the largest multiple of the divisor that
  // fits, because three chained steps there missed the clock on the way to
  // the retry table port. The length is 1 to 32, and 0 is taken as 1.
  function automatic logic [SumBits-1:0] divisor_of(logic [LengthBits-1:0] length);
    return (length == '0) ? SumBits'(1) : SumBits'(length);
  endfunction

  function automatic logic [SumBits-1:0] divide_steps(
      logic [SumBits-1:0] remainder_in, logic [SumBits-1:0] dividend, logic [SumBits-1:0] divisor,
      int first, int last);
    logic [SumBits-1:0] remainder;
    remainder = remainder_in;
    for (int i = first; i >= last; i--) begin
      remainder = {remainder[SumBits-2:0], dividend[i]};
      if (remainder >= divisor) remainder = remainder - divisor;
    end
    return remainder;
  endfunction

  // Remainder of a dividend below eight times the divisor, from the odd
  // multiples 3d, 5d and 7d (the even ones are shifts)
  function automatic logic [SumBits-1:0] remainder_of(
      logic [LowBits-1:0] dividend, logic [SumBits-1:0] divisor, multiples_t odd_multiples);
    logic [        7:0][LowBits-1:0] multiple;
    logic [        7:0]              fits;
    logic [        7:0]              largest;
    logic [LowBits-1:0]              remainder;
    multiple[0] = '0;
    multiple[1] = LowBits'(divisor);
    multiple[2] = LowBits'({divisor, 1'b0});
    multiple[3] = odd_multiples[0];
    multiple[4] = {divisor, 2'b00};
    multiple[5] = odd_multiples[1];
    multiple[6] = LowBits'({odd_multiples[0], 1'b0});
    multiple[7] = odd_multiples[2];
    for (int k = 0; k < 8; k++) fits[k] = (dividend >= multiple[k]);
    largest   = fits & ~(fits >> 1);
    remainder = '0;
    for (int k = 0; k < 8; k++) begin
      if (largest[k]) remainder |= dividend - multiple[k];
    end
    return SumBits'(remainder);
  endfunction

  function automatic multiples_t odd_multiples_of(logic [SumBits-1:0] divisor);
    logic [LowBits-1:0] single;
    single = LowBits'(divisor);
    return '{(single << 3) - single, (single << 2) + single, (single << 1) + single};
  endfunction

  function automatic logic walk_start(cl_step_e step, logic [cl_job_pkg::CL_WALK_BITS-1:0] walk);
    return (step == CL_STEP_RETRY) && (walk == '0);
  endfunction

  // A valley or soft command with a non-zero walk takes its center from the
  // retry entry of walk position 0, for a job whose walk gave no vector
  function automatic logic center_lookup(cl_step_e step, logic [cl_job_pkg::CL_WALK_BITS-1:0] walk);
    return ((step == CL_STEP_VALLEY) || (step == CL_STEP_SOFT2) || (step == CL_STEP_SOFT3))
        && (walk != '0);
  endfunction

  function automatic logic table_center(cl_step_e step, logic [cl_job_pkg::CL_WALK_BITS-1:0] walk);
    return (step == CL_STEP_RETRY) || center_lookup(step, walk);
  endfunction

  function automatic logic is_sweep(cl_step_e step, cl_role_t role);
    return (step == CL_STEP_VALLEY) && (role == CL_ROLE_VALLEY_BASE);
  endfunction

  // An XOR member read is one sense at zero offsets, staged like a retry read
  function automatic logic is_member(cl_step_e step, cl_role_t role);
    return (step == CL_STEP_XOR) && (role >= CL_ROLE_XOR_BASE);
  endfunction

  function automatic logic is_soft(cl_step_e step, cl_role_t role);
    return ((step == CL_STEP_SOFT2) && (role == CL_ROLE_SOFT_CENTER))
        || ((step == CL_STEP_SOFT3)
            && ((role == CL_ROLE_SOFT_CENTER) || (role == CL_ROLE_SOFT_MINUS2)));
  endfunction

  // Read levels of each page type
  function automatic level_mask_t page_mask(cl_page_type_e page_type);
    unique case (page_type)
      CL_PAGE_LOWER:  return level_mask_t'(7'b001_0001);
      CL_PAGE_MIDDLE: return level_mask_t'(7'b010_1010);
      CL_PAGE_UPPER:  return level_mask_t'(7'b100_0100);
      default:        return '0;
    endcase
  endfunction

  function automatic level_t page_level_count(cl_page_type_e page_type);
    return (page_type == CL_PAGE_MIDDLE) ? level_t'(3) : level_t'(2);
  endfunction

  // Level j of the page as a one-hot mask
  function automatic level_mask_t page_level(cl_page_type_e page_type, level_t j);
    unique case (page_type)
      CL_PAGE_LOWER: return (j == '0) ? level_mask_t'(7'b000_0001) : level_mask_t'(7'b001_0000);
      CL_PAGE_MIDDLE: begin
        unique case (j)
          level_t'(0): return level_mask_t'(7'b000_0010);
          level_t'(1): return level_mask_t'(7'b000_1000);
          default:     return level_mask_t'(7'b010_0000);
        endcase
      end
      CL_PAGE_UPPER: return (j == '0) ? level_mask_t'(7'b000_0100) : level_mask_t'(7'b100_0000);
      default:       return '0;
    endcase
  endfunction

  // Multiple of a step as shifts and an add, |multiple| <= 3
  function automatic delta_t scale_step(logic [7:0] step, multiple_t multiple);
    logic   [1:0] magnitude;
    delta_t       scaled;
    magnitude = (multiple < 0) ? 2'(-multiple) : 2'(multiple);
    scaled = (magnitude[0] ? delta_t'({1'b0, step}) : '0)
        + (magnitude[1] ? delta_t'({1'b0, step, 1'b0}) : '0);
    return (multiple < 0) ? -scaled : scaled;
  endfunction

  function automatic cl_offset_t saturate(logic signed [SumOffsetBits-1:0] value);
    if (value < OffsetMin) return cl_offset_t'(OffsetMin);
    if (value > OffsetMax) return cl_offset_t'(OffsetMax);
    return cl_offset_t'(value);
  endfunction

  // Soft roles 1..5 are 0, -1, +1, -2 and +2 soft steps
  function automatic multiple_t soft_multiple(cl_role_t role);
    unique case (role)
      CL_ROLE_SOFT_MINUS1: return multiple_t'(-1);
      CL_ROLE_SOFT_PLUS1:  return multiple_t'(1);
      CL_ROLE_SOFT_MINUS2: return multiple_t'(-2);
      CL_ROLE_SOFT_PLUS2:  return multiple_t'(2);
      default:             return '0;
    endcase
  endfunction

  // Stage registers
  logic                         b_valid_q;
  cl_sense_cmd_t                b_cmd_q;
  logic                         b_kill_q;
  logic                         b_fresh_q;
  entry_t                       b_hist_q;
  logic                         c_valid_q;
  cl_sense_cmd_t                c_cmd_q;
  logic                         c_kill_q;
  logic          [ SumBits-1:0] c_partial_q;
  logic          [SplitBit-1:0] c_low_q;
  logic          [ SumBits-1:0] c_divisor_q;
  multiples_t                   c_multiples_q;
  entry_t                       c_entry;
  logic                         d_valid_q;
  cl_sense_cmd_t                d_cmd_q;
  logic                         d_kill_q;
  entry_t                       d_entry_q;
  logic                         d_fresh_q;
  cl_offsets_t                  d_offsets_q;
  logic                         d_sweep_q;
  logic                         d_soft_q;
  cl_role_t                     d_role_q;
  cl_role_t                     d_last_role_q;
  level_t                       d_level_q;
  position_t                    d_position_q;
  entry_t        [ CL_JOBS-1:0] start_q;

  logic                         b_kill;
  logic                         c_kill;
  logic                         d_staged;
  logic                         d_withdraw;
  logic                         d_final;
  logic                         d_take;
  logic                         d_free;
  logic                         c_move;
  logic                         c_free;
  logic                         c_sweep;
  logic                         c_soft;
  cl_role_t                     c_last_role;
  logic                         b_move;
  logic                         b_free;
  logic                         a_lookup;
  logic                         a_move;
  entry_t                       b_hist;
  entry_t                       b_start;
  logic          [ SumBits-1:0] b_sum;
  logic          [ SumBits-1:0] b_divisor;
  logic          [ SumBits-1:0] b_partial;
  cl_offsets_t                  d_center;
  level_mask_t                  d_moved;
  delta_t                       d_delta;
  cl_offsets_t                  d_offsets;

  // Kill marks. While an abort runs, every command of its owner in stages B
  // to D is marked, and a command that moves takes its mark along.
  function automatic logic aborted(cl_jobref_t owner);
    return abort_active_i && (owner == abort_owner_i);
  endfunction

  assign b_kill = b_valid_q && (b_kill_q || aborted(b_cmd_q.owner));
  assign c_kill = c_valid_q && (c_kill_q || aborted(c_cmd_q.owner));

  // Stage flow
  assign d_staged = !d_sweep_q && !d_soft_q && ((d_cmd_q.role == CL_ROLE_READ) || is_member(
      d_cmd_q.step, d_cmd_q.role
  ));
  assign d_withdraw = d_kill_q || aborted(d_cmd_q.owner);
  assign d_final = (d_role_q == d_last_role_q);
  assign issue_valid_o = d_valid_q && !d_withdraw && (!d_staged || slot_available_i);
  assign withdraw_valid_o = d_valid_q && d_withdraw && (!d_staged || slot_available_i);
  assign d_take = (issue_valid_o && issue_ready_i) || (withdraw_valid_o && withdraw_ready_i);
  assign d_free = !d_valid_q || (d_take && d_final);
  assign c_move = c_valid_q && d_free;
  assign c_free = !c_valid_q || c_move;
  assign b_move = b_valid_q && c_free;
  assign b_free = !b_valid_q || b_move;

  // Stage A: history lookup at the start of a walk
  assign a_lookup = walk_start(cmd_i.step, cmd_i.walk) || center_lookup(cmd_i.step, cmd_i.walk);
  assign lookup_valid_o = cmd_valid_i && a_lookup && b_free;
  assign lookup_group_o = cmd_i.block[CL_GROUP_LSB+:CL_GROUP_BITS];
  assign lookup_page_type_o = cmd_i.page_type;
  assign cmd_ready_o = b_free && (!a_lookup || lookup_ready_i);
  assign a_move = cmd_valid_i && cmd_ready_o;

  // Stage B: entry of the walk position
  assign b_hist = b_fresh_q ? lookup_entry_i : b_hist_q;
  assign b_start = (walk_start(
      b_cmd_q.step, b_cmd_q.walk
  ) || center_lookup(
      b_cmd_q.step, b_cmd_q.walk
  )) ? b_hist : start_q[b_cmd_q.owner.job];
  assign b_sum = SumBits'(b_start)
      + ((b_cmd_q.step == CL_STEP_RETRY) ? SumBits'(b_cmd_q.walk) : '0);
  assign b_divisor = divisor_of(cfg_i.retry_length[b_cmd_q.page_type]);
  assign b_partial = divide_steps('0, b_sum, b_divisor, SumBits - 1, SplitBit);

  // Stage C: the last division steps
  assign c_entry = entry_t'(remainder_of(
      LowBits'({c_partial_q, c_low_q}), c_divisor_q, c_multiples_q
  ));

  // Stage C to D: retry table lookup and the request count
  assign retry_rd_en_o = c_move && table_center(c_cmd_q.step, c_cmd_q.walk);
  assign retry_rd_page_type_o = c_cmd_q.page_type;
  assign retry_rd_entry_o = c_entry;

  assign c_sweep = is_sweep(c_cmd_q.step, c_cmd_q.role);
  assign c_soft = is_soft(c_cmd_q.step, c_cmd_q.role);

  always_comb begin
    c_last_role = c_cmd_q.role;
    if (c_sweep) begin
      c_last_role = (page_level_count(c_cmd_q.page_type) == level_t'(3)) ? SweepLastRole3 :
          SweepLastRole2;
    end else if (c_soft) begin
      c_last_role = (c_cmd_q.step == CL_STEP_SOFT2) ? CL_ROLE_SOFT_PLUS1 : CL_ROLE_SOFT_PLUS2;
    end
  end

  // Stage D: table offsets arrive in the first cycle and are held after it
  always_comb begin
    d_center = d_cmd_q.center;
    if (table_center(d_cmd_q.step, d_cmd_q.walk)) begin
      d_center = d_fresh_q ? retry_rd_offsets_i : d_offsets_q;
    end else if (is_member(d_cmd_q.step, d_cmd_q.role)) begin
      d_center = '0;
    end
  end

  // Levels moved and by how much
  always_comb begin
    d_moved = '0;
    d_delta = '0;
    if (d_sweep_q) begin
      d_moved = page_level(d_cmd_q.page_type, d_level_q);
      d_delta = scale_step(cfg_i.sweep_step,
                           multiple_t'({1'b0, d_position_q}) - multiple_t'(CenterPosition));
    end else if (d_soft_q) begin
      d_moved = page_mask(d_cmd_q.page_type);
      d_delta = scale_step(cfg_i.soft_step, soft_multiple(d_role_q));
    end
  end

  always_comb begin
    for (int l = 0; l < CL_LEVELS; l++) begin
      d_offsets[l] = d_moved[l] ? saturate(SumOffsetBits'(d_center[l]) + SumOffsetBits'(d_delta)) :
          d_center[l];
    end
  end

  assign slot_job_o = d_cmd_q.owner.job;

  always_comb begin
    issue_req_o = '0;
    issue_req_o.tag = '{job: d_cmd_q.owner.job, role: d_role_q, gen: d_cmd_q.owner.gen};
    issue_req_o.die = d_cmd_q.die;
    issue_req_o.block = d_cmd_q.block;
    issue_req_o.page = d_cmd_q.page;
    issue_req_o.page_type = d_cmd_q.page_type;
    issue_req_o.codeword = d_cmd_q.codeword;
    issue_req_o.offsets = d_offsets;
  end

  assign issue_staged_o = d_staged;
  assign issue_slot_o = slot_i;
  assign issue_soft_o = d_soft_q;
  assign issue_soft_slot_o = d_cmd_q.soft_slot;
  assign issue_entry_o = (d_cmd_q.step == CL_STEP_RETRY) ? d_entry_q : '0;
  assign issue_center_o = d_center;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_fresh_q <= 1'b0;
      b_kill_q <= 1'b0;
      c_valid_q <= 1'b0;
      c_kill_q <= 1'b0;
      d_valid_q <= 1'b0;
      d_kill_q <= 1'b0;
      d_fresh_q <= 1'b0;
      d_sweep_q <= 1'b0;
      d_soft_q <= 1'b0;
      d_role_q <= '0;
      d_last_role_q <= '0;
      d_level_q <= '0;
      d_position_q <= '0;
    end else begin
      if (b_free) b_valid_q <= a_move;
      b_fresh_q <= a_move && a_lookup;
      if (c_free) c_valid_q <= b_move;
      if (d_free) d_valid_q <= c_move;
      d_fresh_q <= retry_rd_en_o;
      b_kill_q  <= a_move ? cmd_kill_i : b_kill;
      c_kill_q  <= b_move ? b_kill : c_kill;
      d_kill_q  <= c_move ? c_kill : (d_valid_q && d_withdraw);

      // Expansion counters
      if (c_move) begin
        d_sweep_q <= c_sweep;
        d_soft_q <= c_soft;
        d_role_q <= c_cmd_q.role;
        d_last_role_q <= c_last_role;
        d_level_q <= '0;
        d_position_q <= '0;
      end else if (d_take && !d_final) begin
        d_role_q <= d_role_q + 1'b1;
        if (d_position_q == position_t'(CL_SWEEP_POSITIONS - 1)) begin
          d_position_q <= '0;
          d_level_q <= d_level_q + 1'b1;
        end else begin
          d_position_q <= d_position_q + 1'b1;
        end
      end
    end
  end

  // Data
  always_ff @(posedge clk_i) begin
    if (a_move) b_cmd_q <= cmd_i;
    if (b_fresh_q) b_hist_q <= lookup_entry_i;
    if (b_move) begin
      c_cmd_q <= b_cmd_q;
      c_partial_q <= b_partial;
      c_low_q <= b_sum[SplitBit-1:0];
      c_divisor_q <= b_divisor;
      c_multiples_q <= odd_multiples_of(b_divisor);
    end
    if (c_move) begin
      d_cmd_q   <= c_cmd_q;
      d_entry_q <= c_entry;
    end
    if (d_fresh_q) d_offsets_q <= retry_rd_offsets_i;
  end

  // Walk start per job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (b_move && walk_start(b_cmd_q.step, b_cmd_q.walk)) begin
      start_q[b_cmd_q.owner.job] <= b_hist;
    end
  end

  // verilog_format: off
  // An abort may turn a waiting request into a withdrawn one
  `CL_ASSERT(cl_sense_plan_issue_stable,
             (issue_valid_o && !issue_ready_i)
             |=> ((issue_valid_o || withdraw_valid_o) && $stable(issue_req_o)))
  `CL_ASSERT(cl_sense_plan_withdraw_stable,
             (withdraw_valid_o && !withdraw_ready_i)
             |=> (withdraw_valid_o && $stable(issue_req_o)))
  `CL_ASSERT(cl_sense_plan_one_way, !(issue_valid_o && withdraw_valid_o))
  `CL_ASSERT(cl_sense_plan_member_command,
             (cmd_valid_i && (cmd_i.step == CL_STEP_XOR))
             |-> ((cmd_i.role >= CL_ROLE_XOR_BASE) && (cmd_i.walk == '0)))
  `CL_ASSERT(cl_sense_plan_page_type, cmd_valid_i |-> (2'(cmd_i.page_type) != 2'd3))
  `CL_ASSERT(cl_sense_plan_length_range,
             b_valid_q |-> ((cfg_i.retry_length[b_cmd_q.page_type] != '0)
                            && (cfg_i.retry_length[b_cmd_q.page_type] <= 6'(CL_RETRY_ENTRIES))))
  `CL_ASSERT(cl_sense_plan_walk_range, cmd_valid_i |-> (32'(cmd_i.walk) < CL_RETRY_ENTRIES))
  `CL_ASSERT(cl_sense_plan_lookup_stable, (lookup_valid_o && !lookup_ready_i) |=> lookup_valid_o)

  // Expansion
  `CL_ASSERT(cl_sense_plan_role_in_range, d_valid_q |-> (d_role_q <= d_last_role_q))
  `CL_ASSERT(cl_sense_plan_sweep_roles,
             (d_valid_q && d_sweep_q)
             |-> ((d_role_q == CL_ROLE_VALLEY_BASE + cl_role_t'(CL_SWEEP_POSITIONS)
                               * cl_role_t'(d_level_q) + cl_role_t'(d_position_q))
                  && (32'(d_level_q) < CL_PAGE_LEVELS_MAX)
                  && (32'(d_position_q) < CL_SWEEP_POSITIONS)))
  `CL_ASSERT(cl_sense_plan_soft_roles,
             (d_valid_q && d_soft_q)
             |-> ((d_role_q >= CL_ROLE_SOFT_CENTER) && (d_role_q <= CL_ROLE_SOFT_PLUS2)))
  `CL_ASSERT(cl_sense_plan_single_request, (d_valid_q && !d_sweep_q && !d_soft_q) |-> d_final)
  `CL_ASSERT(cl_sense_plan_sweep_read_only,
             (cmd_valid_i && (cmd_i.step == CL_STEP_VALLEY))
             |-> ((cmd_i.role == CL_ROLE_VALLEY_BASE) || (cmd_i.role == CL_ROLE_READ)))
  `CL_ASSERT(cl_sense_plan_soft_command,
             (cmd_valid_i && ((cmd_i.step == CL_STEP_SOFT2) || (cmd_i.step == CL_STEP_SOFT3)))
             |-> is_soft(cmd_i.step, cmd_i.role))
  `CL_ASSERT(cl_sense_plan_read_center_given,
             (cmd_valid_i && (cmd_i.step == CL_STEP_VALLEY) && (cmd_i.role == CL_ROLE_READ))
             |-> (cmd_i.walk == '0))
  `CL_ASSERT(cl_sense_plan_moved_on_page,
             d_valid_q |-> ((d_moved & ~page_mask(d_cmd_q.page_type)) == '0))
  // verilog_format: on

endmodule
