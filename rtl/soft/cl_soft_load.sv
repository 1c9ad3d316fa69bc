// Load commands and read queues of the decode-input loader
//
// A load command reads its LLR table entry from the registered command, then
// takes the keystream start state and queues the load. A hard load requests
// its codeword from the buffer as it is queued, and a soft load is served
// from its slot. Slot words read ahead of the beat intake wait in a small FIFO.
`include "cl_assert.svh"

module cl_soft_load
  import cl_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 3,
    parameter int unsigned LANES = CL_AXI_DATA_BITS,
    localparam int unsigned LfsrBits = 32,
    localparam int unsigned Choices = 1 << (CL_SOFT_INDEX_BITS + 1),
    localparam int unsigned SlotCountBits = $clog2(SLOT_DEPTH + 1)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Load commands
    input  logic                                           load_valid_i,
    output logic                                           load_ready_o,
    input  cl_load_cmd_t                                   load_i,
    input  logic          [       LfsrBits-1:0]            jump_state_i,
    // LLR table lookup
    output logic                                           llr_rd_en_o,
    output cl_die_t                                        llr_rd_die_o,
    output cl_page_type_e                                  llr_rd_page_type_o,
    output cl_llr_mode_e                                   llr_rd_mode_o,
    input  cl_llr_t       [CL_SOFT_INDICES-1:0]            llr_rd_table_i,
    // Buffer read request
    output logic                                           rd_req_valid_o,
    input  logic                                           rd_req_ready_i,
    output cl_axi_req_t                                    rd_req_o,
    // Oldest load waiting for its data
    output logic                                           head_valid_o,
    input  logic                                           head_pop_i,
    output cl_bank_t                                       head_bank_o,
    output cl_src_e                                        head_src_o,
    output cl_soft_slot_t                                  head_slot_o,
    output logic                                           head_use_w1_o,
    output logic                                           head_use_w2_o,
    output cl_llr_t       [        Choices-1:0]            head_llr_o,
    output logic          [       LfsrBits-1:0]            head_start_o,
    // Slot words as read
    input  logic                                           slot_push_valid_i,
    input  logic          [ CL_SOFT_PLANES-1:0][LANES-1:0] slot_push_planes_i,
    input  logic                                           slot_push_error_i,
    output logic                                           slot_valid_o,
    input  logic                                           slot_pop_i,
    output logic          [ CL_SOFT_PLANES-1:0][LANES-1:0] slot_planes_o,
    output logic                                           slot_error_o,
    output logic          [  SlotCountBits-1:0]            slot_count_o
);

  localparam int unsigned LoadsInFlight = 2;
  localparam cl_llr_t LlrRefused = cl_llr_t'(-8);

  // LLR of a raw bit, indexed by {h, w1, w2, keystream}
  typedef cl_llr_t [Choices-1:0] llr_choice_t;

  // Three planes of one slot word: h, w1, w2
  typedef logic [CL_SOFT_PLANES-1:0][LANES-1:0] planes_t;

  // Slot word as read, error for a double-bit error or a poisoned slot
  typedef struct packed {
    logic    error;
    planes_t planes;
  } slot_word_t;

  typedef struct packed {
    cl_bank_t            bank;
    cl_src_e             src;
    cl_soft_slot_t       slot;
    logic                use_w1;
    logic                use_w2;
    llr_choice_t         llr;
    logic [LfsrBits-1:0] start;
  } load_entry_t;

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_TABLE,
    CMD_LOOKUP,
    CMD_ISSUE
  } cmd_state_e;

  // Command: table lookup, jump ahead, read request
  cmd_state_e                           cmd_state_q;
  cmd_state_e                           cmd_state_d;
  cl_bank_t                             cmd_bank_q;
  cl_src_e                              cmd_src_q;
  cl_soft_slot_t                        cmd_slot_q;
  cl_llr_mode_e                         cmd_mode_q;
  cl_die_t                              cmd_die_q;
  cl_page_type_e                        cmd_page_type_q;
  logic          [CL_AXI_ADDR_BITS-1:0] cmd_addr_q;
  load_entry_t                          entry_q;
  logic                                 command_taken;
  logic                                 entry_push;
  logic                                 entry_push_ready;
  logic                                 entry_from_slot;

  assign load_ready_o = (cmd_state_q == CMD_IDLE);
  assign command_taken = load_valid_i && load_ready_o;

  // The table is read from the registered command, so no path runs from the
  // load port straight to the table RAM in cl_regs.
  assign llr_rd_en_o = (cmd_state_q == CMD_TABLE);
  assign llr_rd_die_o = cmd_die_q;
  assign llr_rd_page_type_o = cmd_page_type_q;
  assign llr_rd_mode_o = cmd_mode_q;

  // A soft load reads its slot, so it needs no buffer request
  assign entry_from_slot = (entry_q.src == CL_SRC_SLOT);
  assign rd_req_valid_o = (cmd_state_q == CMD_ISSUE) && !entry_from_slot && entry_push_ready;
  assign rd_req_o.addr = cmd_addr_q;
  assign rd_req_o.beats = CL_AXI_REQ_BEATS_BITS'(CL_CW_BEATS);
  assign entry_push = (cmd_state_q == CMD_ISSUE) && entry_push_ready
                    && (entry_from_slot || rd_req_ready_i);

  always_comb begin
    cmd_state_d = cmd_state_q;
    unique case (cmd_state_q)
      CMD_IDLE: if (command_taken) cmd_state_d = CMD_TABLE;
      CMD_TABLE: cmd_state_d = CMD_LOOKUP;
      CMD_LOOKUP: cmd_state_d = CMD_ISSUE;
      CMD_ISSUE: if (entry_push) cmd_state_d = CMD_IDLE;
      default: cmd_state_d = CMD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q <= CMD_IDLE;
    end else begin
      cmd_state_q <= cmd_state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (command_taken) begin
      cmd_bank_q <= load_i.bank;
      cmd_src_q <= load_i.src;
      cmd_slot_q <= load_i.soft_slot;
      cmd_mode_q <= load_i.mode;
      cmd_die_q <= load_i.die;
      cmd_page_type_q <= load_i.page_type;
      cmd_addr_q <= load_i.src_addr;
    end
    if (cmd_state_q == CMD_LOOKUP) begin
      entry_q.bank   <= cmd_bank_q;
      entry_q.src    <= cmd_src_q;
      entry_q.slot   <= cmd_slot_q;
      entry_q.use_w1 <= (cmd_src_q == CL_SRC_SLOT) && (cmd_mode_q != CL_MODE_HARD);
      entry_q.use_w2 <= (cmd_src_q == CL_SRC_SLOT) && (cmd_mode_q == CL_MODE_SOFT3);
      for (int unsigned i = 0; i < CL_SOFT_INDICES; i++) begin
        entry_q.llr[2*i]   <= llr_rd_table_i[i];
        entry_q.llr[2*i+1] <= -llr_rd_table_i[i];
      end
      entry_q.start <= jump_state_i;
    end
  end

  // Loads waiting for their data
  load_entry_t                               head;
  logic        [$clog2(LoadsInFlight+1)-1:0] entry_count_unused;

  cl_fifo #(
      .T    (load_entry_t),
      .DEPTH(LoadsInFlight)
  ) u_entry_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(entry_push),
      .push_ready_o(entry_push_ready),
      .push_data_i (entry_q),
      .pop_valid_o (head_valid_o),
      .pop_ready_i (head_pop_i),
      .pop_data_o  (head),
      .count_o     (entry_count_unused)
  );

  assign head_bank_o = head.bank;
  assign head_src_o = head.src;
  assign head_slot_o = head.slot;
  assign head_use_w1_o = head.use_w1;
  assign head_use_w2_o = head.use_w2;
  assign head_llr_o = head.llr;
  assign head_start_o = head.start;

  // Slot reads run ahead of the beat intake into a small FIFO, because the
  // RAM data is only defined two cycles after the read.
  slot_word_t slot_push_word;
  slot_word_t slot_fifo_data;
  logic       slot_push_ready;

  assign slot_push_word.planes = slot_push_planes_i;
  assign slot_push_word.error  = slot_push_error_i;

  cl_fifo #(
      .T    (slot_word_t),
      .DEPTH(SLOT_DEPTH)
  ) u_slot_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(slot_push_valid_i),
      .push_ready_o(slot_push_ready),
      .push_data_i (slot_push_word),
      .pop_valid_o (slot_valid_o),
      .pop_ready_i (slot_pop_i),
      .pop_data_o  (slot_fifo_data),
      .count_o     (slot_count_o)
  );

  assign slot_planes_o = slot_fifo_data.planes;
  assign slot_error_o  = slot_fifo_data.error;

  logic unused_signals;
  assign unused_signals = ^{load_i.owner, load_i.seed, load_i.codeword, slot_push_ready};

  // Checks
  logic table_refused;

  always_comb begin
    table_refused = 1'b0;
    for (int unsigned i = 0; i < CL_SOFT_INDICES; i++) begin
      table_refused |= (llr_rd_table_i[i] == LlrRefused);
    end
  end

  `CL_ASSERT_KNOWN(cl_soft_load_valid_known, load_valid_i)
  `CL_ASSERT_STABLE(cl_soft_rd_req_stable, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `CL_ASSERT_STABLE(cl_soft_load_stable, load_valid_i, load_ready_o, load_i)
  `CL_ASSERT(cl_soft_table_in_range, (cmd_state_q == CMD_LOOKUP) |-> !table_refused)
  `CL_ASSERT(cl_soft_slot_fifo_room, slot_push_valid_i |-> slot_push_ready)
  `CL_ASSERT_INIT(cl_soft_beats_fit, CL_CW_BEATS < (1 << CL_AXI_REQ_BEATS_BITS))

endmodule
