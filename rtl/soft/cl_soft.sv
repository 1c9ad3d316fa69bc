// Decode-input loader and soft slots
//
// A load command looks up its LLR table entry and computes the keystream start
// state of its codeword. A hard load then requests the codeword from the
// buffer, and a soft load reads the planes it needs from its slot. Each 256-bit
// word is mapped through the table by its soft index, descrambled and written
// to the bank one column at a time, and load_done follows the last column.
`include "cl_assert.svh"

module cl_soft
  import cl_pkg::*, cl_code_pkg::*;
#(
    parameter int unsigned SLOTS = CL_SOFT_SLOTS,
    parameter int unsigned LANES = CL_AXI_DATA_BITS
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  cl_cfg_t                              cfg_i,
    // Sense tap
    input  logic                                 tap_valid_i,
    output logic                                 tap_ready_o,
    input  cl_sense_tap_t                        tap_i,
    // Soft slot ownership
    input  logic                                 soft_claim_valid_i,
    input  cl_soft_claim_t                       soft_claim_i,
    input  logic                                 soft_release_valid_i,
    input  cl_soft_slot_t                        soft_release_i,
    output cl_soft_valid_t [  CL_SOFT_SLOTS-1:0] soft_valid_o,
    // Load commands
    input  logic                                 load_valid_i,
    output logic                                 load_ready_o,
    input  cl_load_cmd_t                         load_i,
    // Bank writes, one column each
    output logic                                 bank_wr_valid_o,
    output cl_bank_write_t                       bank_wr_o,
    output logic                                 load_done_valid_o,
    input  logic                                 load_done_ready_i,
    output cl_load_done_t                        load_done_o,
    // LLR table lookup
    output logic                                 llr_rd_en_o,
    output cl_die_t                              llr_rd_die_o,
    output cl_page_type_e                        llr_rd_page_type_o,
    output cl_llr_mode_e                         llr_rd_mode_o,
    input  cl_llr_t        [CL_SOFT_INDICES-1:0] llr_rd_table_i,
    // Buffer read client
    output logic                                 rd_req_valid_o,
    input  logic                                 rd_req_ready_i,
    output cl_axi_req_t                          rd_req_o,
    input  logic                                 rd_data_valid_i,
    output logic                                 rd_data_ready_o,
    input  cl_beat_t                             rd_data_i,
    input  logic                                 rd_data_last_i,
    input  logic                                 rd_data_error_i,
    // Error injection and memory events
    input  cl_inject_t                           inject_i,
    output logic                                 inject_done_o,
    output cl_mem_events_t                       mem_corrected_o,
    output cl_mem_events_t                       mem_uncorrected_o
);

  localparam int unsigned LfsrBits = 32;
  localparam int unsigned BeatIndexBits = $clog2(CL_CW_BEATS);
  localparam int unsigned DoneDepth = 2;
  localparam int unsigned OutstandingBits = $clog2(DoneDepth + 1);
  localparam int unsigned SlotDepth = 3;
  localparam int unsigned SlotLatency = 2;
  localparam int unsigned SlotCountBits = $clog2(SlotDepth + 1);
  localparam int unsigned SlotWordBits = $clog2(CL_CW_BEATS + 1);
  localparam int unsigned SlotAddrBits = $clog2(CL_CW_BEATS);
  localparam int unsigned Choices = 1 << (CL_SOFT_INDEX_BITS + 1);

  // Three planes of one word: h, w1, w2
  typedef logic [LANES-1:0] lanes_t;
  typedef lanes_t [CL_SOFT_PLANES-1:0] planes_t;

  // Planes a soft load needs, bit r - 1 for soft role r
  function automatic cl_soft_valid_t needed_senses(cl_llr_mode_e mode);
    unique case (mode)
      CL_MODE_SOFT2: return cl_soft_valid_t'(5'b00111);
      CL_MODE_SOFT3: return cl_soft_valid_t'(5'b11111);
      default: return cl_soft_valid_t'(5'b00001);
    endcase
  endfunction

  // Commands and read queues
  logic                              command_taken;
  logic          [     LfsrBits-1:0] jump_state;
  logic                              head_valid;
  logic                              head_pop;
  logic                              head_from_slot;
  cl_bank_t                          head_bank;
  cl_src_e                           head_src;
  cl_soft_slot_t                     head_slot;
  logic                              head_use_w1;
  logic                              head_use_w2;
  cl_llr_t       [      Choices-1:0] head_llr;
  logic          [     LfsrBits-1:0] head_start;
  logic                              slot_rd_valid;
  planes_t                           slot_rd_planes;
  logic                              slot_rd_error;
  logic                              slot_pop;
  logic                              slot_fifo_valid;
  planes_t                           slot_fifo_planes;
  logic                              slot_fifo_error;
  logic          [SlotCountBits-1:0] slot_fifo_count;

  assign command_taken = load_valid_i && load_ready_o;

  cl_soft_load #(
      .SLOT_DEPTH(SlotDepth),
      .LANES     (LANES)
  ) u_load (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .load_valid_i      (load_valid_i),
      .load_ready_o      (load_ready_o),
      .load_i            (load_i),
      .jump_state_i      (jump_state),
      .llr_rd_en_o       (llr_rd_en_o),
      .llr_rd_die_o      (llr_rd_die_o),
      .llr_rd_page_type_o(llr_rd_page_type_o),
      .llr_rd_mode_o     (llr_rd_mode_o),
      .llr_rd_table_i    (llr_rd_table_i),
      .rd_req_valid_o    (rd_req_valid_o),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_req_o          (rd_req_o),
      .head_valid_o      (head_valid),
      .head_pop_i        (head_pop),
      .head_bank_o       (head_bank),
      .head_src_o        (head_src),
      .head_slot_o       (head_slot),
      .head_use_w1_o     (head_use_w1),
      .head_use_w2_o     (head_use_w2),
      .head_llr_o        (head_llr),
      .head_start_o      (head_start),
      .slot_push_valid_i (slot_rd_valid),
      .slot_push_planes_i(slot_rd_planes),
      .slot_push_error_i (slot_rd_error),
      .slot_valid_o      (slot_fifo_valid),
      .slot_pop_i        (slot_pop),
      .slot_planes_o     (slot_fifo_planes),
      .slot_error_o      (slot_fifo_error),
      .slot_count_o      (slot_fifo_count)
  );

  assign head_from_slot = head_valid && (head_src == CL_SRC_SLOT);

  // Soft slots
  logic                           slot_rd_req;
  logic                           slot_rd_gnt;
  logic       [ SlotWordBits-1:0] slot_word_q;
  cl_jobref_t [CL_SOFT_SLOTS-1:0] slot_owner;

  cl_soft_slots #(
      .SLOTS(SLOTS),
      .LANES(LANES)
  ) u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tap_valid_i      (tap_valid_i),
      .tap_ready_o      (tap_ready_o),
      .tap_i            (tap_i),
      .claim_valid_i    (soft_claim_valid_i),
      .claim_i          (soft_claim_i),
      .release_valid_i  (soft_release_valid_i),
      .release_i        (soft_release_i),
      .valid_o          (soft_valid_o),
      .owner_o          (slot_owner),
      .rd_req_i         (slot_rd_req),
      .rd_gnt_o         (slot_rd_gnt),
      .rd_slot_i        (head_slot),
      .rd_word_i        (slot_word_q[SlotAddrBits-1:0]),
      .rd_planes_i      ({head_use_w2, head_use_w1, 1'b1}),
      .rd_valid_o       (slot_rd_valid),
      .rd_planes_o      (slot_rd_planes),
      .rd_error_o       (slot_rd_error),
      .inject_i         (inject_i),
      .inject_done_o    (inject_done_o),
      .mem_corrected_o  (mem_corrected_o),
      .mem_uncorrected_o(mem_uncorrected_o)
  );

  // Slot reads wait for room in the slot FIFO of cl_soft_load, counting the
  // reads still on their way out of the RAM.
  logic [SlotLatency-1:0] slot_issued_q;
  logic [SlotCountBits:0] slot_in_flight;

  assign slot_in_flight = (SlotCountBits + 1)'(slot_issued_q[0])
                        + (SlotCountBits + 1)'(slot_issued_q[1]);
  assign slot_rd_req = head_from_slot && (slot_word_q != SlotWordBits'(CL_CW_BEATS))
                    && ((SlotCountBits + 1)'(slot_fifo_count) + slot_in_flight
                        <= (SlotCountBits + 1)'(SlotDepth - 1) + (SlotCountBits + 1)'(slot_pop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_issued_q <= '0;
    end else begin
      slot_issued_q <= {slot_issued_q[0], slot_rd_gnt};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_word_q <= '0;
    end else if (head_pop) begin
      slot_word_q <= '0;
    end else if (slot_rd_gnt) begin
      slot_word_q <= slot_word_q + 1'b1;
    end
  end

  // Beat intake
  logic    [  BeatIndexBits-1:0] beat_q;
  logic                          beat_first;
  logic                          beat_last;
  logic                          beat_open;
  logic                          beat_valid;
  logic                          beat_take;
  logic                          beat_error;
  logic                          beat_mem_error;
  logic                          load_error;
  logic                          load_mem_error;
  logic                          load_error_q;
  logic                          load_mem_error_q;
  logic    [OutstandingBits-1:0] outstanding_q;
  logic                          done_pop;
  planes_t                       beat_raw;

  assign beat_first = (beat_q == '0);
  assign beat_last = (beat_q == BeatIndexBits'(CL_CW_BEATS - 1));
  assign beat_open = head_valid && (!beat_first || (outstanding_q < OutstandingBits'(DoneDepth)));
  assign beat_valid = head_from_slot ? slot_fifo_valid : rd_data_valid_i;
  assign beat_take = beat_open && beat_valid;
  assign beat_error = !head_from_slot && rd_data_error_i;
  assign beat_mem_error = head_from_slot && slot_fifo_error;
  assign load_error = beat_error || (!beat_first && load_error_q);
  assign load_mem_error = beat_mem_error || (!beat_first && load_mem_error_q);
  assign rd_data_ready_o = beat_open && !head_from_slot;
  assign slot_pop = beat_open && head_from_slot;
  assign head_pop = beat_take && beat_last;

  // Plane words of the beat, unused planes as zero
  always_comb begin
    if (head_from_slot) begin
      beat_raw[0] = slot_fifo_planes[0];
      beat_raw[1] = head_use_w1 ? slot_fifo_planes[1] : '0;
      beat_raw[2] = head_use_w2 ? slot_fifo_planes[2] : '0;
    end else begin
      beat_raw = '0;
      beat_raw[0] = lanes_t'(cl_lanes_of_beat(LANES, rd_data_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      load_error_q <= 1'b0;
      load_mem_error_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      if (beat_take) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
        load_error_q <= load_error;
        load_mem_error_q <= load_mem_error;
      end
      outstanding_q <= outstanding_q + OutstandingBits'(beat_take && beat_first)
                     - OutstandingBits'(done_pop);
    end
  end

  // Descrambler and zero count of the h plane
  cl_beat_t                          keystream;
  logic                              count_valid;
  logic     [CL_ZERO_COUNT_BITS-1:0] zero_count;

  cl_descr u_descr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .jump_valid_i   (command_taken),
      .jump_seed_i    (load_i.seed),
      .jump_codeword_i(load_i.codeword),
      .jump_state_o   (jump_state),
      .beat_valid_i   (beat_take),
      .beat_first_i   (beat_first),
      .beat_last_i    (beat_last),
      .beat_start_i   (head_start),
      .beat_raw_i     (cl_beat_of_lanes(LANES, cl_beat_t'(beat_raw[0]))),
      .keystream_o    (keystream),
      .count_valid_o  (count_valid),
      .zero_count_o   (zero_count)
  );

  // LLR mapping, two stages up to the bank write. The stage 1 registers sit
  // in cl_soft_map, so the map_*_q nets below are their outputs.
  logic     map_valid_q;
  logic     map_last_q;
  logic     map_error_q;
  logic     map_mem_error_q;
  cl_bank_t map_bank_q;

  cl_soft_map #(
      .LANES(LANES)
  ) u_map (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .beat_valid_i    (beat_take),
      .beat_last_i     (beat_last),
      .beat_error_i    (load_error),
      .beat_mem_error_i(load_mem_error),
      .beat_index_i    (beat_q),
      .beat_bank_i     (head_bank),
      .beat_llr_i      (head_llr),
      .beat_raw_i      (beat_raw),
      .keystream_i     (keystream),
      .map_valid_o     (map_valid_q),
      .map_last_o      (map_last_q),
      .map_error_o     (map_error_q),
      .map_mem_error_o (map_mem_error_q),
      .map_bank_o      (map_bank_q),
      .bank_wr_valid_o (bank_wr_valid_o),
      .bank_wr_o       (bank_wr_o)
  );

  // Load done once the zero count of the last beat is in
  logic                                    finish_pending_q;
  cl_bank_t                                finish_bank_q;
  logic                                    finish_error_q;
  logic                                    finish_mem_error_q;
  cl_load_done_t                           done_push_data;
  logic                                    done_push_ready;
  logic          [$clog2(DoneDepth+1)-1:0] done_count_unused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_pending_q <= 1'b0;
      finish_bank_q <= '0;
      finish_error_q <= 1'b0;
      finish_mem_error_q <= 1'b0;
    end else if (map_valid_q && map_last_q) begin
      finish_pending_q <= 1'b1;
      finish_bank_q <= map_bank_q;
      finish_error_q <= map_error_q;
      finish_mem_error_q <= map_mem_error_q;
    end else if (count_valid) begin
      finish_pending_q <= 1'b0;
    end
  end

  assign done_push_data.bank = finish_bank_q;
  assign done_push_data.error = finish_error_q;
  assign done_push_data.mem_error = finish_mem_error_q;
  assign done_push_data.zero_count = zero_count;
  assign done_pop = load_done_valid_o && load_done_ready_i;

  cl_fifo #(
      .T    (cl_load_done_t),
      .DEPTH(DoneDepth)
  ) u_done_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(count_valid),
      .push_ready_o(done_push_ready),
      .push_data_i (done_push_data),
      .pop_valid_o (load_done_valid_o),
      .pop_ready_i (load_done_ready_i),
      .pop_data_o  (load_done_o),
      .count_o     (done_count_unused)
  );

  logic unused_inputs;
  assign unused_inputs = ^cfg_i;

  // Checks
  `CL_ASSERT_KNOWN(cl_soft_rd_data_valid_known, rd_data_valid_i)
  `CL_ASSERT_STABLE(cl_soft_load_done_stable, load_done_valid_o, load_done_ready_i, load_done_o)
  `CL_ASSERT(cl_soft_data_has_load, rd_data_valid_i |-> head_valid)
  `CL_ASSERT(cl_soft_data_last_aligned,
             (rd_data_valid_i && rd_data_ready_o) |-> (rd_data_last_i == beat_last))
  `CL_ASSERT(
      cl_soft_slot_planes_valid,
      (command_taken && (load_i.src == CL_SRC_SLOT)) |-> ((soft_valid_o[load_i.soft_slot] & needed_senses(
      load_i.mode)) == needed_senses(load_i.mode)))
  `CL_ASSERT(
      cl_soft_slot_owner,
      (command_taken && (load_i.src == CL_SRC_SLOT)) |-> (slot_owner[load_i.soft_slot] == load_i.owner))
  `CL_ASSERT(cl_soft_slot_read_lands, slot_rd_valid == slot_issued_q[SlotLatency-1])
  `CL_ASSERT(cl_soft_mem_error_from_slot,
             load_done_valid_o |-> !(load_done_o.mem_error && load_done_o.error))
  `CL_ASSERT(cl_soft_slot_data_has_load, slot_fifo_valid |-> head_from_slot)
  `CL_ASSERT(cl_soft_done_room, count_valid |-> done_push_ready)
  `CL_ASSERT(cl_soft_done_after_columns, count_valid |-> finish_pending_q)
  `CL_ASSERT(cl_soft_outstanding_range, outstanding_q <= OutstandingBits'(DoneDepth))
  `CL_ASSERT_INIT(cl_soft_lanes,
                  (LANES >= 2) && (LANES <= CL_AXI_DATA_BITS) && (2 * (LANES / 2) == LANES))

endmodule
