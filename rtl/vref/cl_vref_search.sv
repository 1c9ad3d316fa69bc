// Valley search over the sweep counts of one job
//
// A request reads the job's 21 table words in order, one a cycle, and the
// counts stream through three stages: the bin between adjacent positions,
// the 3-tap smoothing and a running minimum per level. After the last level
// the bin midpoints are added to the center on the page's levels, saturated,
// and the response is queued. Levels the page does not read still take their
// seven cycles, with the RAM read turned off, so the latency does not depend
// on the page type.
`include "cl_assert.svh"

module cl_vref_search
  import cl_pkg::*, cl_valley_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  cl_valley_sweep_t sweep_step_i,
    input  logic             valley_req_valid_i,
    output logic             valley_req_ready_o,
    input  cl_valley_req_t   valley_req_i,
    output logic             valley_rsp_valid_o,
    input  logic             valley_rsp_ready_i,
    output cl_valley_rsp_t   valley_rsp_o,
    output logic             read_en_o,
    output cl_valley_addr_t  read_addr_o,
    input  cl_valley_entry_t read_entry_i
);

  localparam int unsigned SearchCountBits = $clog2(CL_VALLEY_SEARCHES + 1);
  localparam int unsigned LevelCountBits = $clog2(CL_PAGE_LEVELS_MAX + 1);
  localparam cl_valley_level_t LastSlot = cl_valley_level_t'(CL_PAGE_LEVELS_MAX - 1);
  localparam cl_valley_position_t LastPosition = cl_valley_position_t'(CL_SWEEP_POSITIONS - 1);
  localparam cl_valley_bin_t LastBin = cl_valley_bin_t'(CL_VALLEY_BINS - 1);
  localparam cl_valley_sum_t OffsetMax = cl_valley_sum_t'(127);
  localparam cl_valley_sum_t OffsetMin = -cl_valley_sum_t'(128);

  typedef logic [LevelCountBits-1:0] level_count_t;

  // Read levels of a page type, as in the NAND model
  function automatic level_count_t page_level_count(cl_page_type_e page_type);
    unique case (page_type)
      CL_PAGE_LOWER:  return level_count_t'(2);
      CL_PAGE_MIDDLE: return level_count_t'(3);
      CL_PAGE_UPPER:  return level_count_t'(2);
      default:        return '0;
    endcase
  endfunction

  function automatic cl_valley_read_level_t page_level(cl_page_type_e page_type,
                                                       cl_valley_level_t slot);
    unique case (page_type)
      CL_PAGE_LOWER:  return (slot == 2'd0) ? 3'd0 : 3'd4;
      CL_PAGE_MIDDLE: return (slot == 2'd0) ? 3'd1 : (slot == 2'd1) ? 3'd3 : 3'd5;
      default:        return (slot == 2'd0) ? 3'd2 : 3'd6;
    endcase
  endfunction

  // Bin midpoint relative to the center, (bin - 3) x step + floor(step / 2)
  function automatic cl_valley_sum_t bin_delta(cl_valley_bin_t bin, cl_valley_sweep_t sweep);
    cl_valley_sum_t step;
    cl_valley_sum_t half;
    step = cl_valley_sum_t'(sweep);
    half = cl_valley_sum_t'(sweep[CL_VALLEY_SWEEP_BITS-1:1]);
    unique case (bin)
      3'd0:    return half - step - (step <<< 1);
      3'd1:    return half - (step <<< 1);
      3'd2:    return half - step;
      3'd3:    return half;
      3'd4:    return half + step;
      default: return half + (step <<< 1);
    endcase
  endfunction

  function automatic cl_offset_t saturate(cl_valley_sum_t sum);
    if (sum > OffsetMax) return cl_offset_t'(127);
    if (sum < OffsetMin) return cl_offset_t'(-128);
    return cl_offset_t'(sum);
  endfunction

  // Request and searches in flight
  logic                       req_fire;
  logic                       rsp_fire;
  logic                       reading_q;
  logic                       read_last;
  logic [SearchCountBits-1:0] searches_q;

  assign req_fire = valley_req_valid_i && valley_req_ready_o;
  assign rsp_fire = valley_rsp_valid_o && valley_rsp_ready_i;
  // A request is taken only while the table port is free, so a count held
  // during the previous search is written in that cycle, before our reads.
  assign valley_req_ready_o = !reading_q && (searches_q < SearchCountBits'(CL_VALLEY_SEARCHES));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      searches_q <= '0;
    end else begin
      searches_q <= searches_q + SearchCountBits'(req_fire) - SearchCountBits'(rsp_fire);
    end
  end

  // Read sequence: 7 positions of each level slot
  cl_valley_level_t    slot_q;
  cl_valley_position_t position_q;
  cl_valley_addr_t     addr_q;
  cl_valley_req_t      read_req_q;
  cl_valley_req_t      tail_req_q;

  cl_valley_level_t    slot_next;
  logic                slot_read;
  logic                slot_next_read;
  logic                read_en_q;

  assign read_last = reading_q && (slot_q == LastSlot) && (position_q == LastPosition);
  assign slot_next = (position_q == LastPosition) ? slot_q + 1'b1 : slot_q;
  assign slot_read = level_count_t'(slot_q) < page_level_count(read_req_q.page_type);
  assign slot_next_read = level_count_t'(slot_next) < page_level_count(read_req_q.page_type);
  assign read_en_o = read_en_q;
  assign read_addr_o = addr_q;

  // The read enable is a flop because it selects the address of every macro
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      read_en_q <= 1'b0;
      slot_q <= '0;
      position_q <= '0;
    end else if (req_fire) begin
      reading_q <= 1'b1;
      read_en_q <= page_level_count(valley_req_i.page_type) != '0;
      slot_q <= '0;
      position_q <= '0;
    end else if (reading_q) begin
      reading_q <= !read_last;
      read_en_q <= !read_last && slot_next_read;
      slot_q <= slot_next;
      position_q <= (position_q == LastPosition) ? '0 : position_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      read_req_q <= valley_req_i;
      addr_q <= cl_valley_addr_t'(valley_req_i.owner.job) * cl_valley_addr_t'(CL_SWEEP_SENSES_MAX);
    end else if (reading_q) begin
      addr_q <= addr_q + 1'b1;
    end
    if (read_last) tail_req_q <= read_req_q;
  end

  // Stage 1: RAM word out, bin between this position and the last
  logic                data_valid_q;
  logic                data_used_q;
  cl_gen_t             data_gen_q;
  cl_valley_level_t    data_slot_q;
  cl_valley_position_t data_position_q;
  logic                data_last_q;
  cl_count_t           count_prev_q;
  cl_count_t           count;
  cl_count_t           bin_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= reading_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reading_q) begin
      data_used_q <= read_en_o;
      data_gen_q <= read_req_q.owner.gen;
      data_slot_q <= slot_q;
      data_position_q <= position_q;
      data_last_q <= read_last;
    end
  end

  assign count = read_entry_i.ones;
  assign bin_d = (count > count_prev_q) ? count - count_prev_q : count_prev_q - count;

  // Stage 2: smoothing, s[i] = b[i-1] + b[i] + b[i+1] with the end bins doubled
  logic             bin_valid_q;
  cl_valley_bin_t   bin_index_q;
  cl_valley_level_t bin_slot_q;
  logic             bin_last_q;
  cl_count_t        bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_valid_q <= 1'b0;
    end else begin
      bin_valid_q <= data_valid_q && (data_position_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      count_prev_q <= count;
      bin_q <= bin_d;
      bin_index_q <= cl_valley_bin_t'(data_position_q - 1'b1);
      bin_slot_q <= data_slot_q;
      bin_last_q <= data_last_q;
    end
  end

  // The bin before bin_q and the one before that
  cl_count_t         near_q;
  cl_count_t         far_q;
  logic              end_q;
  cl_valley_level_t  end_slot_q;
  logic              end_last_q;
  logic              smooth_valid;
  cl_valley_bin_t    smooth_index;
  cl_valley_level_t  smooth_slot;
  logic              smooth_last;
  cl_valley_smooth_t smooth_d;

  always_comb begin
    smooth_valid = 1'b0;
    smooth_index = bin_index_q - 1'b1;
    smooth_slot = bin_slot_q;
    smooth_last = 1'b0;
    smooth_d = cl_valley_smooth_t'(far_q) + cl_valley_smooth_t'(near_q) + cl_valley_smooth_t'(bin_q);
    if (end_q) begin
      smooth_valid = 1'b1;
      smooth_index = LastBin;
      smooth_slot = end_slot_q;
      smooth_last = end_last_q;
      smooth_d = cl_valley_smooth_t'(far_q) + cl_valley_smooth_t'(near_q) + cl_valley_smooth_t'(near_q);
    end else if (bin_valid_q && (bin_index_q != '0)) begin
      smooth_valid = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q <= 1'b0;
    end else begin
      end_q <= bin_valid_q && (bin_index_q == LastBin);
    end
  end

  always_ff @(posedge clk_i) begin
    if (bin_valid_q) begin
      far_q <= (bin_index_q == '0) ? bin_q : near_q;
      near_q <= bin_q;
      end_slot_q <= bin_slot_q;
      end_last_q <= bin_last_q;
    end
  end

  // Stage 3: running minimum, the lowest bin on a tie
  logic              smooth_valid_q;
  cl_valley_bin_t    smooth_index_q;
  cl_valley_level_t  smooth_slot_q;
  logic              smooth_last_q;
  cl_valley_smooth_t smooth_q;
  cl_valley_smooth_t min_q;
  cl_valley_bin_t    min_bin_q;
  logic              smooth_lower;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smooth_valid_q <= 1'b0;
    end else begin
      smooth_valid_q <= smooth_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (smooth_valid) begin
      smooth_index_q <= smooth_index;
      smooth_slot_q <= smooth_slot;
      smooth_last_q <= smooth_last;
      smooth_q <= smooth_d;
    end
  end

  assign smooth_lower = (smooth_index_q == '0) || (smooth_q < min_q);

  cl_valley_bin_t [CL_PAGE_LEVELS_MAX-1:0] best_bin_q;
  logic                                    done_q;

  always_ff @(posedge clk_i) begin
    if (smooth_valid_q && smooth_lower) begin
      min_q <= smooth_q;
      min_bin_q <= smooth_index_q;
    end
    if (smooth_valid_q && (smooth_index_q == LastBin)) begin
      best_bin_q[smooth_slot_q] <= smooth_lower ? smooth_index_q : min_bin_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= smooth_valid_q && (smooth_index_q == LastBin) && smooth_last_q;
    end
  end

  // Stage 4: best offsets on the page's levels
  cl_valley_rsp_t rsp_d;
  level_count_t   tail_levels;

  assign tail_levels = page_level_count(tail_req_q.page_type);

  always_comb begin
    rsp_d.owner = tail_req_q.owner;
    rsp_d.best  = tail_req_q.center;
    for (int unsigned slot = 0; slot < CL_PAGE_LEVELS_MAX; slot++) begin
      if (level_count_t'(slot) < tail_levels) begin
        rsp_d.best[page_level(
          tail_req_q.page_type, cl_valley_level_t'(slot)
        )] = saturate(
          cl_valley_sum_t'(tail_req_q.center[page_level(
            tail_req_q.page_type, cl_valley_level_t'(slot)
          )]) + bin_delta(
            best_bin_q[slot], sweep_step_i)
        );
      end
    end
  end

  // Responses
  logic                       rsp_push_ready;
  logic [SearchCountBits-1:0] rsp_queued;

  cl_fifo #(
      .T    (cl_valley_rsp_t),
      .DEPTH(CL_VALLEY_SEARCHES)
  ) u_rsp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(done_q),
      .push_ready_o(rsp_push_ready),
      .push_data_i (rsp_d),
      .pop_valid_o (valley_rsp_valid_o),
      .pop_ready_i (valley_rsp_ready_i),
      .pop_data_o  (valley_rsp_o),
      .count_o     (rsp_queued)
  );

  `CL_ASSERT_KNOWN(cl_vref_search_req_valid_known, valley_req_valid_i)
  `CL_ASSERT_KNOWN(cl_vref_search_rsp_ready_known, valley_rsp_ready_i)
  `CL_ASSERT_KNOWN(cl_vref_search_rsp_valid_known, valley_rsp_valid_o)
  `CL_ASSERT_STABLE(cl_vref_search_req_stable, valley_req_valid_i, valley_req_ready_o, valley_req_i)
  `CL_ASSERT_STABLE(cl_vref_search_rsp_stable, valley_rsp_valid_o, valley_rsp_ready_i, valley_rsp_o)
  `CL_ASSERT(cl_vref_search_page_type, valley_req_valid_i |-> (valley_req_i.page_type != 2'd3))
  // Every count the search uses was written for the request's generation
  `CL_ASSERT(cl_vref_search_count_fresh,
             (data_valid_q && data_used_q) |-> (read_entry_i.gen == data_gen_q))
  `CL_ASSERT(cl_vref_search_read_enable, read_en_o == (reading_q && slot_read))
  `CL_ASSERT(cl_vref_search_count_range, searches_q <= SearchCountBits'(CL_VALLEY_SEARCHES))
  `CL_ASSERT(cl_vref_search_queued, rsp_queued <= searches_q)
  `CL_ASSERT(cl_vref_search_push_room, done_q |-> rsp_push_ready)
  `CL_ASSERT(cl_vref_search_end_gap, end_q |-> !bin_valid_q)
  `CL_ASSERT_INIT(cl_vref_search_latency, CL_VALLEY_SEARCH_LATENCY == CL_SWEEP_SENSES_MAX + 6)
  `CL_ASSERT_INIT(cl_vref_search_sum_width, (128 + 3 * 255) < (1 << (CL_VALLEY_SUM_BITS - 1)))

endmodule
