// Descriptor and completion rings
//
// Each ring is 64 entries of eight 32-bit words, held as eight word-wide
// RAMs so that software reaches one word and the block a whole entry per
// access. The descriptor at DESC_HEAD is copied into an output register
// before it is offered, so software reads of the ring never disturb it.
// Completions are written whole at CPL_TAIL.
`include "cl_assert.svh"

module cl_regs_rings
  import cl_pkg::*;
  import cl_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,
    input logic enable_i,

    input  logic           access_valid_i,
    input  cl_reg_access_t access_i,
    output logic           access_done_o,
    output cl_reg_data_t   access_rdata_o,
    output logic           desc_entry_refused_o,
    output logic           desc_tail_refused_o,
    output logic           cpl_head_refused_o,

    output logic     desc_valid_o,
    input  logic     desc_ready_i,
    output cl_desc_t desc_o,

    input  logic    cpl_valid_i,
    output logic    cpl_ready_o,
    input  cl_cpl_t cpl_i,

    output logic cpl_written_o,
    output logic cpl_pending_o
);

  typedef logic [CL_RING_ENTRY_BITS-1:0] entry_t;
  typedef logic [CL_RING_WORD_BITS-1:0] word_t;
  typedef logic [CL_RING_WORDS-1:0][CL_REG_DATA_BITS-1:0] ring_entry_t;

  localparam cl_ring_ptr_t RingFull = cl_ring_ptr_t'(CL_RING_ENTRIES);
  localparam int unsigned EntryLsb = $clog2(CL_REG_RING_ENTRY_BYTES);

  // Pointers
  cl_ring_ptr_t                     desc_head_q;
  cl_ring_ptr_t                     desc_tail_q;
  cl_ring_ptr_t                     cpl_head_q;
  cl_ring_ptr_t                     cpl_tail_q;
  cl_ring_ptr_t                     desc_count;
  cl_ring_ptr_t                     cpl_count;

  // Access decode
  cl_reg_addr_t                     word_addr;
  entry_t                           access_entry;
  word_t                            access_word;
  logic                             sel_desc_ring;
  logic                             sel_cpl_ring;
  logic                             sel_desc_head;
  logic                             sel_desc_tail;
  logic                             sel_cpl_head;
  logic                             sel_cpl_tail;
  logic                             access_write;
  logic                             access_read;

  // Descriptor ring
  logic         [CL_RING_WORDS-1:0] desc_re;
  entry_t                           desc_raddr;
  ring_entry_t                      desc_rdata;
  logic         [CL_RING_WORDS-1:0] desc_we;
  logic                             desc_take;
  cl_ring_ptr_t                     desc_head_next;
  cl_ring_ptr_t                     desc_head_step_q;
  logic                             fetch_if_take;
  logic                             fetch_if_hold;
  logic                             fetch_read;
  logic                             fetch_capture_q;
  logic                             desc_valid_q;
  cl_desc_t                         desc_q;
  entry_t                           desc_relative;
  logic                             desc_owned;
  logic                             desc_sw_read_new;
  logic                             desc_sw_read_wait_q;
  logic                             desc_sw_read;
  logic                             desc_sw_capture_q;
  cl_ring_ptr_t                     desc_tail_new;
  cl_ring_ptr_t                     desc_count_new;
  logic                             desc_tail_ok;

  // Completion ring
  logic                             cpl_take;
  logic                             cpl_sw_read;
  logic                             cpl_sw_capture_q;
  ring_entry_t                      cpl_rdata;
  cl_ring_ptr_t                     cpl_head_new;
  cl_ring_ptr_t                     cpl_advance;
  logic                             cpl_head_ok;

  // Register reads
  logic                             reg_done_q;
  cl_reg_data_t                     reg_rdata_q;
  word_t                            read_word_q;

  assign desc_count = desc_tail_q - desc_head_q;
  assign cpl_count = cpl_tail_q - cpl_head_q;

  assign word_addr = {access_i.addr[CL_REG_ADDR_BITS-1:2], 2'b00};
  assign access_entry = access_i.addr[EntryLsb+:CL_RING_ENTRY_BITS];
  assign access_word = access_i.addr[2+:CL_RING_WORD_BITS];
  assign sel_desc_ring = (access_i.addr[15:11] == CL_REG_DESC_RING[15:11]);
  assign sel_cpl_ring = (access_i.addr[15:11] == CL_REG_CPL_RING[15:11]);
  assign sel_desc_head = (word_addr == CL_REG_DESC_HEAD);
  assign sel_desc_tail = (word_addr == CL_REG_DESC_TAIL);
  assign sel_cpl_head = (word_addr == CL_REG_CPL_HEAD);
  assign sel_cpl_tail = (word_addr == CL_REG_CPL_TAIL);
  assign access_write = access_valid_i && access_i.write;
  assign access_read = access_valid_i && !access_i.write;

  // Descriptor fetch
  //
  // The read of the next entry is issued in the cycle the current one is
  // taken, and the entry is offered two cycles later. The ready comes late
  // from the scheduler's event pick, so both outcomes of the take are worked
  // out from registers and the ready only selects between them.
  assign desc_take = desc_valid_q && desc_ready_i;
  assign desc_head_next = desc_take ? desc_head_step_q : desc_head_q;
  assign fetch_if_take = live_i && enable_i && !fetch_capture_q && (desc_tail_q != desc_head_step_q);
  assign fetch_if_hold = live_i && enable_i && !fetch_capture_q && !desc_valid_q
                         && (desc_tail_q != desc_head_q);
  assign fetch_read = desc_take ? fetch_if_take : fetch_if_hold;

  // Entries from head up to tail belong to the block
  assign desc_relative = access_entry - desc_head_q[CL_RING_ENTRY_BITS-1:0];
  assign desc_owned = (cl_ring_ptr_t'(desc_relative) < desc_count);

  // Software reads of the descriptor ring wait for a free read port
  assign desc_sw_read_new = access_read && sel_desc_ring;
  assign desc_sw_read = (desc_sw_read_new || desc_sw_read_wait_q) && !fetch_read;

  always_comb begin
    if (desc_take) begin
      desc_raddr = fetch_if_take ? desc_head_step_q[CL_RING_ENTRY_BITS-1:0] : access_entry;
    end else begin
      desc_raddr = fetch_if_hold ? desc_head_q[CL_RING_ENTRY_BITS-1:0] : access_entry;
    end
    desc_re = '0;
    desc_we = '0;
    for (int unsigned w = 0; w < CL_RING_WORDS; w++) begin
      desc_re[w] = fetch_read || (desc_sw_read && (access_word == word_t'(w)));
      desc_we[w] = access_write && sel_desc_ring && access_i.full_word && !desc_owned
                   && (access_word == word_t'(w));
    end
  end

  for (genvar w = 0; w < CL_RING_WORDS; w++) begin : g_desc_ram
    cl_ram_1r1w #(
        .DEPTH(CL_RING_ENTRIES),
        .WIDTH(CL_REG_DATA_BITS)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (desc_re[w]),
        .raddr_i(desc_raddr),
        .rdata_o(desc_rdata[w]),
        .we_i   (desc_we[w]),
        .waddr_i(access_entry),
        .wdata_i(access_i.wdata)
    );
  end

  // Doorbell check against the head before any fetch in this cycle
  assign desc_tail_new = access_i.wdata[CL_RING_PTR_BITS-1:0];
  assign desc_count_new = desc_tail_new - desc_head_q;
  assign desc_tail_ok = (desc_count_new <= RingFull) && (desc_count_new >= desc_count);

  // Completion write and head check against the tail before the write
  assign cpl_ready_o = live_i && (cpl_count != RingFull);
  assign cpl_take = cpl_valid_i && cpl_ready_o;
  assign cpl_head_new = access_i.wdata[CL_RING_PTR_BITS-1:0];
  assign cpl_advance = cpl_head_new - cpl_head_q;
  assign cpl_head_ok = (cpl_advance <= cpl_count);
  assign cpl_sw_read = access_read && sel_cpl_ring;

  for (genvar w = 0; w < CL_RING_WORDS; w++) begin : g_cpl_ram
    cl_ram_1r1w #(
        .DEPTH(CL_RING_ENTRIES),
        .WIDTH(CL_REG_DATA_BITS)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (cpl_sw_read && (access_word == word_t'(w))),
        .raddr_i(access_entry),
        .rdata_o(cpl_rdata[w]),
        .we_i   (cpl_take),
        .waddr_i(cpl_tail_q[CL_RING_ENTRY_BITS-1:0]),
        .wdata_i(cpl_i[w*CL_REG_DATA_BITS+:CL_REG_DATA_BITS])
    );
  end

  // Pointers and control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_head_q <= '0;
      desc_head_step_q <= cl_ring_ptr_t'(1);
      desc_tail_q <= '0;
      cpl_head_q <= '0;
      cpl_tail_q <= '0;
      fetch_capture_q <= 1'b0;
      desc_valid_q <= 1'b0;
      desc_sw_read_wait_q <= 1'b0;
      desc_sw_capture_q <= 1'b0;
      cpl_sw_capture_q <= 1'b0;
      reg_done_q <= 1'b0;
    end else begin
      desc_head_q <= desc_head_next;
      desc_head_step_q <= desc_head_next + 1'b1;
      if (access_write && sel_desc_tail && desc_tail_ok) begin
        desc_tail_q <= desc_tail_new;
      end

      if (cpl_take) begin
        cpl_tail_q <= cpl_tail_q + 1'b1;
      end
      if (access_write && sel_cpl_head && cpl_head_ok) begin
        cpl_head_q <= cpl_head_new;
      end

      fetch_capture_q <= fetch_read;
      desc_valid_q <= fetch_capture_q || (desc_valid_q && !desc_ready_i);

      desc_sw_read_wait_q <= (desc_sw_read_new || desc_sw_read_wait_q) && fetch_read;
      desc_sw_capture_q <= desc_sw_read;
      cpl_sw_capture_q <= cpl_sw_read;
      reg_done_q <= access_valid_i && !(access_read && (sel_desc_ring || sel_cpl_ring));
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_capture_q) begin
      desc_q <= cl_desc_t'(desc_rdata);
    end
    if (access_valid_i) begin
      read_word_q <= access_word;
      reg_rdata_q <= '0;
      if (sel_desc_head) reg_rdata_q[CL_RING_PTR_BITS-1:0] <= desc_head_q;
      if (sel_desc_tail) reg_rdata_q[CL_RING_PTR_BITS-1:0] <= desc_tail_q;
      if (sel_cpl_head) reg_rdata_q[CL_RING_PTR_BITS-1:0] <= cpl_head_q;
      if (sel_cpl_tail) reg_rdata_q[CL_RING_PTR_BITS-1:0] <= cpl_tail_q;
    end
  end

  assign desc_valid_o = desc_valid_q;
  assign desc_o = desc_q;

  // Access response
  assign access_done_o = reg_done_q || desc_sw_capture_q || cpl_sw_capture_q;
  always_comb begin
    access_rdata_o = reg_rdata_q;
    if (desc_sw_capture_q) access_rdata_o = desc_rdata[read_word_q];
    if (cpl_sw_capture_q) access_rdata_o = cpl_rdata[read_word_q];
  end

  // Refusals
  assign desc_entry_refused_o = access_write && sel_desc_ring && access_i.full_word && desc_owned;
  assign desc_tail_refused_o = access_write && sel_desc_tail && !desc_tail_ok;
  assign cpl_head_refused_o = access_write && sel_cpl_head && !cpl_head_ok;

  assign cpl_written_o = cpl_take;
  assign cpl_pending_o = (cpl_count != '0);

  `CL_ASSERT(cl_regs_rings_desc_count, desc_count <= RingFull)
  `CL_ASSERT(cl_regs_rings_head_step, desc_head_step_q == desc_head_q + 1'b1)
  `CL_ASSERT(cl_regs_rings_cpl_count, cpl_count <= RingFull)
  `CL_ASSERT_STABLE(cl_regs_rings_desc_stable, desc_valid_o, desc_ready_i, desc_o)
  `CL_ASSERT_STABLE(cl_regs_rings_cpl_stable, cpl_valid_i, cpl_ready_o, cpl_i)
  `CL_ASSERT(cl_regs_rings_desc_in_ring, desc_valid_o |-> (desc_count != '0))
  `CL_ASSERT(cl_regs_rings_no_owned_write, (desc_we != '0) |-> !desc_owned)
  `CL_ASSERT(cl_regs_rings_one_done, $onehot0({reg_done_q, desc_sw_capture_q, cpl_sw_capture_q}))
  `CL_ASSERT(cl_regs_rings_quiet_before_live, !live_i |-> !(desc_valid_o || cpl_ready_o))

endmodule
