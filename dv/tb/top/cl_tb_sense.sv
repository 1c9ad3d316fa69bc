// Channel sequencer model: per-die sense queues answering from the NAND model
module cl_tb_sense
  import cl_pkg::*;
  import cl_tb_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   req_valid_i,
    output logic                   req_ready_o,
    input  cl_sense_req_t          req_i,
    output logic                   tvalid_o,
    input  logic                   tready_i,
    output logic           [127:0] tdata_o,
    output logic                   tlast_o,
    output cl_sense_user_t         tuser_o
);

  localparam int unsigned Dies = 64;

  // One response on the stream
  typedef struct {
    int           request;
    cl_tag_t      tag;
    sense_fault_e fault;
    int           beats;
    int           fail_beat;
    bit           spurious;
    bit           stale;
  } response_t;


  // Knobs, set by the test
  int              req_ready_pct = 60;
  int              tvalid_pct = 85;
  int              sense_min = 300;
  int              sense_max = 1500;
  bit              noisy_status = 1'b0;
  int              spurious_pct = 0;
  // A response of an unknown tag is shown from the next reset on and held until taken
  bit              reset_response;
  cl_tag_t         reset_response_tag;

  // State
  sense_request_t  requests            [       $];
  sense_request_t  request_log         [       $];
  sense_request_t  start_log           [       $];
  // Stream beats taken so far of each answered request, by serial
  int              beats_taken         [int];
  response_end_t   end_log             [       $];
  response_t       stale_q             [       $];
  int              die_q               [    Dies]         [$];
  int              die_busy            [    Dies];
  longint unsigned die_done            [    Dies];
  response_t       ready_q             [       $];
  sense_fault_e    plan                [longint unsigned] [$];
  int              seen                [longint unsigned];
  tb_random        rng;
  longint unsigned cycle;
  byte unsigned    stream_data         [CW_BYTES];
  response_t       current;
  bit              streaming;
  int              beat;
  int              spurious_budget;
  int              spurious_sent;
  int              failed_sent;
  int              length_errors_sent;
  int              withheld = 0;
  int              stale_sent;
  int              responses_sent;
  int              requests_total = 0;
  int              max_queue;

  logic            req_hold_q;
  cl_sense_req_t   req_payload_q;
  bit              reset_response_held;

  initial begin
    failed_sent = 0;
    length_errors_sent = 0;
    spurious_sent = 0;
    stale_sent = 0;
    spurious_budget = 0;
    streaming = 0;
    beat = 0;
    responses_sent = 0;
    max_queue = 0;
    reset_response = 1'b0;
    reset_response_held = 1'b0;
    rng = new(64'h5e25e);
    cycle = 0;
  end

  function automatic void seed(longint unsigned value);
    rng = new(value);
  endfunction

  // Faults for the successive requests of one NAND address; later requests are good
  function automatic void set_plan(nand_addr_t address, sense_fault_e faults[$]);
    longint unsigned key;
    key = addr_key(address);
    plan[key] = faults;
    seen[key] = 0;
  endfunction

  function automatic void inject_spurious(int count);
    spurious_budget += count;
  endfunction

  // Copies of answered responses kept back by SENSE_DUPLICATE go out now, after their
  // jobs have moved on, so the block sees them as stale
  function automatic bit stream_idle();
    return ready_q.size() == 0 && !streaming;
  endfunction

  function automatic void release_stale();
    while (stale_q.size() != 0) ready_q.push_back(stale_q.pop_front());
  endfunction

  // Withheld requests are answered after all, good, in their die's turn
  function automatic void release_withheld();
    foreach (requests[i]) begin
      if (!requests[i].answered && requests[i].fault == SENSE_WITHHOLD) begin
        requests[i].fault = SENSE_GOOD;
        die_q[requests[i].req.die].push_back(i);
        withheld--;
      end
    end
  endfunction

  // The same for the withheld requests of one NAND address only
  function automatic void release_withheld_at(nand_addr_t address);
    foreach (requests[i]) begin
      if (!requests[i].answered && requests[i].fault == SENSE_WITHHOLD
          && addr_key(requests[i].address) == addr_key(address)) begin
        requests[i].fault = SENSE_GOOD;
        die_q[requests[i].req.die].push_back(i);
        withheld--;
      end
    end
  endfunction

  function automatic int outstanding();
    int count;
    count = 0;
    foreach (requests[i]) if (!requests[i].answered && requests[i].fault != SENSE_WITHHOLD) count++;
    return count;
  endfunction

  function automatic nand_addr_t request_address(cl_sense_req_t req);
    nand_addr_t address;
    address.die = req.die;
    address.block = req.block;
    address.page = req.page;
    address.page_type = req.page_type;
    address.codeword = req.codeword;
    return address;
  endfunction

  function automatic void accept(cl_sense_req_t req);
    sense_request_t  entry;
    longint unsigned key;
    entry.cycle = cycle;
    entry.req = req;
    entry.address = request_address(req);
    key = addr_key(entry.address);
    entry.index = seen.exists(key) ? seen[key] : 0;
    entry.serial = requests_total;
    seen[key] = entry.index + 1;
    entry.fault = SENSE_GOOD;
    if (plan.exists(key) && entry.index < plan[key].size()) entry.fault = plan[key][entry.index];
    entry.answered = 1'b0;
    if (req.page_type == 2'd3)
      tb_fail($sformatf("sense request with page type 3, tag %h", req.tag));
    requests.push_back(entry);
    request_log.push_back(entry);
    requests_total++;
    if (entry.fault == SENSE_WITHHOLD) withheld++;
    else die_q[req.die].push_back(requests.size() - 1);
  endfunction

  // Shape of the response for one request
  function automatic response_t make_response(int index);
    response_t rsp;
    rsp.request = index;
    rsp.tag = requests[index].req.tag;
    rsp.fault = requests[index].fault;
    rsp.spurious = 1'b0;
    rsp.stale = 1'b0;
    rsp.fail_beat = -1;
    case (rsp.fault)
      SENSE_FAIL_FIRST: rsp.beats = 1;
      SENSE_FAIL_MID: rsp.beats = rng.range(2, CL_SENSE_BEATS - 1);
      SENSE_FAIL_LAST: rsp.beats = CL_SENSE_BEATS;
      SENSE_SHORT: rsp.beats = rng.range(1, CL_SENSE_BEATS - 1);
      SENSE_LONG: rsp.beats = rng.range(CL_SENSE_BEATS + 1, CL_SENSE_BEATS + 8);
      default: rsp.beats = CL_SENSE_BEATS;
    endcase
    return rsp;
  endfunction

  // Full-length good response that belongs to no request
  function automatic response_t spurious_response();
    response_t rsp;
    rsp.request = -1;
    rsp.fault = SENSE_GOOD;
    rsp.beats = CL_SENSE_BEATS;
    rsp.fail_beat = -1;
    rsp.spurious = 1'b1;
    rsp.stale = 1'b0;
    return rsp;
  endfunction

  // Spurious response: a tag that no job waits for
  function automatic response_t make_spurious();
    response_t rsp;
    rsp = spurious_response();
    rsp.tag.job = cl_job_t'(rng.range(0, CL_JOBS - 1));
    rsp.tag.role = cl_role_t'(rng.chance(50) ? 6 : 7);
    rsp.tag.gen = cl_gen_t'(rng.range(0, 15));
    // A pending request with its generation flipped is not waited for either
    if (rng.chance(50)) begin
      foreach (requests[i]) begin
        if (!requests[i].answered && requests[i].fault != SENSE_WITHHOLD) begin
          rsp.tag = requests[i].req.tag;
          rsp.tag.gen = rsp.tag.gen ^ 4'h8;
          break;
        end
      end
    end
    return rsp;
  endfunction

  // Responses that no job waits for, with the tag of an address's withheld request: one per
  // generation move, with the role replaced when role_value is not negative. They go out in
  // the stream's turn. Returns how many were queued.
  function automatic int inject_tag_copies(nand_addr_t address, int moves[$], int role_value);
    int count;
    count = 0;
    foreach (requests[i]) begin
      if (!requests[i].answered && requests[i].fault == SENSE_WITHHOLD &&
          addr_key(requests[i].address) == addr_key(address)) begin
        foreach (moves[m]) begin
          response_t rsp;
          rsp = spurious_response();
          rsp.tag = requests[i].req.tag;
          rsp.tag.gen = cl_gen_t'(int'(rsp.tag.gen) + moves[m]);
          if (role_value >= 0) rsp.tag.role = cl_role_t'(role_value);
          ready_q.push_back(rsp);
          count++;
        end
      end
    end
    return count;
  endfunction

  function automatic void load_stream(response_t rsp);
    byte offsets[7];
    cl_sense_req_t req;
    if (rsp.request < 0) begin
      foreach (stream_data[i]) stream_data[i] = 8'(rng.next32());
      return;
    end
    req = requests[rsp.request].req;
    for (int l = 0; l < 7; l++) offsets[l] = req.offsets[l];
    if (cl_tb_sense_read(
            int'(req.die),
            int'(req.block),
            int'(req.page),
            int'(req.page_type),
            int'(req.codeword),
            offsets,
            stream_data
        ) != 0) begin
      tb_fail(
          $sformatf(
          "NAND model refused a sense of die %0d block %0d page %0d", req.die, req.block, req.page
          ));
    end
  endfunction

  function automatic logic [127:0] beat_data(int index);
    logic [127:0] data;
    for (int b = 0; b < 16; b++) begin
      int position;
      position = 16 * index + b;
      data[8*b+:8] = (position < CW_BYTES) ? stream_data[position] : 8'(rng.next32());
    end
    return data;
  endfunction

  function automatic cl_sense_status_e final_status(sense_fault_e fault);
    case (fault)
      SENSE_FAIL_FIRST: return CL_SENSE_FAIL;
      SENSE_FAIL_MID: return CL_SENSE_FAIL_BUSY;
      SENSE_FAIL_LAST: return CL_SENSE_FAIL_ECC;
      default: return CL_SENSE_OK;
    endcase
  endfunction

  function automatic void reset_state();
    requests.delete();
    for (int d = 0; d < Dies; d++) begin
      die_q[d].delete();
      die_busy[d] = -1;
    end
    ready_q.delete();
    stale_q.delete();
    start_log.delete();
    beats_taken.delete();
    streaming = 1'b0;
    beat = 0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_o <= 1'b0;
      req_hold_q  <= 1'b0;
      if (!reset_response_held) begin
        reset_state();
        tvalid_o <= 1'b0;
        tdata_o  <= '0;
        tlast_o  <= 1'b0;
        tuser_o  <= '0;
      end
      if (reset_response && !reset_response_held) begin
        cl_sense_user_t user;
        reset_response = 1'b0;
        reset_response_held = 1'b1;
        current = make_spurious();
        reset_response_tag = current.tag;
        spurious_sent++;
        load_stream(current);
        streaming = 1'b1;
        beat = 0;
        user.tag = current.tag;
        user.status = CL_SENSE_OK;
        tvalid_o <= 1'b1;
        tdata_o <= beat_data(0);
        tlast_o <= 1'b0;
        tuser_o <= user;
      end
    end else begin
      reset_response_held = 1'b0;
      cycle++;

      // Request side
      if (req_hold_q) begin
        if (!req_valid_i) tb_fail("sense request valid dropped before ready");
        else if (req_i != req_payload_q) tb_fail("sense request changed before ready");
      end
      req_hold_q <= req_valid_i && !req_ready_o;
      req_payload_q <= req_i;
      if (req_valid_i && req_ready_o) accept(req_i);

      // Dies
      for (int d = 0; d < Dies; d++) begin
        if (die_busy[d] >= 0 && die_done[d] <= cycle) begin
          response_t answer;
          answer = make_response(die_busy[d]);
          ready_q.push_back(answer);
          if (answer.fault == SENSE_DUPLICATE) begin
            answer.stale = 1'b1;
            stale_q.push_back(answer);
          end
          die_busy[d] = -1;
        end
        if (die_busy[d] < 0 && die_q[d].size() != 0) begin
          die_busy[d] = die_q[d].pop_front();
          die_done[d] = cycle + longint'(rng.range(sense_min, sense_max));
        end
      end
      if (ready_q.size() > max_queue) max_queue = ready_q.size();

      // Stream side
      if (tvalid_o && tready_i) begin
        beat++;
        if (current.request >= 0 && !current.stale)
          beats_taken[requests[current.request].serial] = beat;
        if (beat == current.beats) begin
          response_end_t ending;
          streaming = 1'b0;
          responses_sent++;
          if (current.request >= 0 && !current.stale) requests[current.request].answered = 1'b1;
          ending.at = $realtime;
          ending.tag = current.tag;
          ending.request = current.stale ? -1 : current.request;
          ending.stale = current.stale;
          ending.status = final_status(current.fault);
          ending.beats = beat;
          end_log.push_back(ending);
        end
      end
      if (!streaming && spurious_budget > 0 && rng.chance(spurious_pct)) begin
        current = make_spurious();
        spurious_budget--;
        spurious_sent++;
        load_stream(current);
        streaming = 1'b1;
        beat = 0;
      end
      if (!streaming && ready_q.size() != 0) begin
        int pick;
        pick = rng.range(0, ready_q.size() - 1);
        current = ready_q[pick];
        ready_q.delete(pick);
        if (current.stale || current.request < 0) begin
          spurious_sent++;
          if (current.stale) stale_sent++;
        end else begin
          if (current.fault inside {SENSE_FAIL_FIRST, SENSE_FAIL_MID, SENSE_FAIL_LAST})
            failed_sent++;
          if (current.fault inside {SENSE_SHORT, SENSE_LONG}) length_errors_sent++;
          start_log.push_back(requests[current.request]);
        end
        load_stream(current);
        streaming = 1'b1;
        beat = 0;
      end
      if (!(tvalid_o && !tready_i)) begin
        if (streaming && rng.chance(tvalid_pct)) begin
          cl_sense_user_t user;
          bit last;
          last = (beat == current.beats - 1);
          user.tag = current.tag;
          user.status = last ? final_status(current.fault) : CL_SENSE_OK;
          if (!last && noisy_status) user.status = cl_sense_status_e'(rng.range(0, 3));
          tvalid_o <= 1'b1;
          tdata_o  <= beat_data(beat);
          tlast_o  <= last;
          tuser_o  <= user;
        end else begin
          tvalid_o <= 1'b0;
          tlast_o  <= 1'b0;
        end
      end

      req_ready_o <= rng.chance(req_ready_pct);
    end
  end

  // A beat on tdata is held until taken
  logic         t_hold_q;
  logic [146:0] t_payload_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_hold_q <= 1'b0;
    end else begin
      if (t_hold_q && (!tvalid_o || {tdata_o, tlast_o, tuser_o} != t_payload_q))
        tb_fail("sense model changed a beat before tready");
      t_hold_q <= tvalid_o && !tready_i;
      t_payload_q <= {tdata_o, tlast_o, tuser_o};
    end
  end

endmodule
