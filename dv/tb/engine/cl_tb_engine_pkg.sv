// Engine testbench classes: generator, stimulus builder, job record, reference decoder
package cl_tb_engine_pkg;

  import cl_pkg::*;
  import cl_code_pkg::*;
  import cl_model_dpi_pkg::*;

  localparam int unsigned TbN = CL_MODEL_N;
  localparam int unsigned TbCwBytes = CL_MODEL_CW_BYTES;

  typedef enum int {
    TB_EXPECT_DECODE,
    TB_EXPECT_ERASED,
    TB_EXPECT_LOAD_ERROR,
    TB_EXPECT_MEM_ERROR
  } tb_expect_e;

  typedef enum int {
    BANK_FREE,
    BANK_LOADING,
    BANK_LOADED,
    BANK_DECODING
  } tb_bank_state_e;

  typedef struct {
    cl_bank_t        bank;
    longint unsigned due;
  } tb_release_t;

  typedef logic [CL_Z*CL_LLR_BITS-1:0] tb_llr_column_t;

  localparam int unsigned TbBanks = CL_ENGINES * CL_BANKS_PER_ENGINE;

  // Cycles a soft request may sit in cl_dmem before a hard load offered
  // after it counts as overtaking it
  localparam longint unsigned SoftPriorityMargin = 8;

  // Whole-array compares are written as loops, which keeps the generated code small
  function automatic int unsigned tb_codeword_distance(cl_model_cw_t a, cl_model_cw_t b);
    int unsigned distance = 0;
    for (int unsigned i = 0; i < TbCwBytes; i++) distance += $countones(a[i] ^ b[i]);
    return distance;
  endfunction

  // Seeded xorshift64* generator
  class cl_tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 64'd1;
      repeat (8) void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned word();
      longint unsigned value = next();
      return value[63:32];
    endfunction

    // Uniform in 0 to count-1
    function int unsigned below(int unsigned count);
      if (count == 0) return 0;
      return word() % count;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    // Probability in parts per million
    function bit chance(int unsigned ppm);
      return below(1_000_000) < ppm;
    endfunction
  endclass

  // One decode request and everything expected of it
  class cl_tb_job;
    int unsigned number;
    string       label;
    cl_dec_req_t req;
    int unsigned key;
    int unsigned iter_limit;

    cl_model_llr_t llr;
    cl_model_cw_t  hard;
    int unsigned   iterations;
    bit            converged;

    tb_expect_e  expect_kind;
    bit          load_error;
    int unsigned zero_count;

    // A double-bit error: the memory and the iterations the head must carry
    cl_mem_e     expect_mem;
    int unsigned expect_iterations;

    // Progress
    bit          issued;
    bit          loading;
    bit          loaded;
    bit          started;
    bit          output_seen;
    bit          event_seen;
    bit          done;
    cl_bank_t    bank;
    int unsigned engine;
    longint unsigned issue_cycle;
    longint unsigned start_cycle;
    longint unsigned output_cycle;
    longint unsigned finish_cycle;

    function new(int unsigned job_number, string job_label);
      number = job_number;
      label = job_label;
      req = '0;
      expect_kind = TB_EXPECT_DECODE;
      load_error = 1'b0;
      zero_count = 0;
      expect_mem = CL_MEM_LLR;
      expect_iterations = 0;
      {issued, loading, loaded, started, output_seen, event_seen, done} = '0;
    endfunction

    function bit expected_bit(int unsigned index);
      byte unsigned value = hard[index >> 3];
      return value[index & 7];
    endfunction

    function bit channel_bit(int unsigned index);
      return llr[index] < 0;
    endfunction

    function tb_llr_column_t llr_column(int unsigned column);
      tb_llr_column_t value;
      for (int unsigned r = 0; r < CL_Z; r++) begin
        byte llr_value = llr[column * CL_Z + r];
        value[CL_LLR_BITS*r+:CL_LLR_BITS] = llr_value[CL_LLR_BITS-1:0];
      end
      return value;
    endfunction

    function string owner_text();
      return $sformatf("job %0d gen %0d", req.ctx.owner.job, req.ctx.owner.gen);
    endfunction
  endclass

  // Codeword, scrambling, channel and LLR construction through the C model
  class cl_tb_stimulus;
    cl_tb_rng rng;

    cl_model_payload_t    payload;
    cl_model_info_t       info;
    cl_model_cw_t         codeword;
    cl_model_cw_t         keystream;
    cl_model_cw_t         raw;
    cl_model_cw_t         h;
    cl_model_cw_t         w1;
    cl_model_cw_t         w2;
    cl_model_llr_values_t llr_table;
    cl_model_llr_t        llr;
    int unsigned          channel_errors;
    int unsigned          seed;
    int unsigned          codeword_index;

    function new(cl_tb_rng generator);
      rng = generator;
    endfunction

    function void random_payload();
      foreach (payload[i]) payload[i] = 8'(rng.word());
    endfunction

    function void encode();
      cl_dpi_encode(payload, codeword);
    endfunction

    // Information bytes with a CRC field that does not match, so the
    // codeword is valid but cl_post would call it a miscorrection
    function void encode_bad_crc();
      foreach (info[i]) info[i] = (i < CL_MODEL_PAYLOAD_BYTES) ? payload[i] : 8'd0;
      for (int b = 0; b < 4; b++) info[CL_MODEL_PAYLOAD_BYTES+b] = 8'(rng.word());
      cl_dpi_encode_info(info, codeword);
    endfunction

    function void scramble(int unsigned seed_value, int unsigned index);
      seed = seed_value;
      codeword_index = index;
      cl_dpi_keystream(seed, codeword_index, keystream);
      foreach (raw[i]) raw[i] = codeword[i] ^ keystream[i];
    endfunction

    // Flip bits of the raw read at a raw BER in parts per million
    function void channel(int unsigned ber_ppm);
      channel_errors = 0;
      h = raw;
      for (int unsigned i = 0; i < TbN; i++) begin
        if (rng.chance(ber_ppm)) begin
          h[i>>3][i&7] = ~h[i>>3][i&7];
          channel_errors++;
        end
      end
    endfunction

    // Soft planes: a wrong bit sits near the read level more often than a
    // right one, so w1 and w2 are set mostly on wrong bits
    function void soft_planes(cl_llr_mode_e mode, int unsigned ber_ppm);
      int unsigned noise_ppm = (ber_ppm * 3 > 200_000) ? 200_000 : ber_ppm * 3;
      for (int unsigned i = 0; i < TbCwBytes; i++) begin
        w1[i] = 8'd0;
        w2[i] = 8'd0;
      end
      if (mode == CL_MODE_HARD) return;
      for (int unsigned i = 0; i < TbN; i++) begin
        bit wrong = h[i>>3][i&7] ^ raw[i>>3][i&7];
        bit near1 = wrong ? rng.chance(700_000) : rng.chance(noise_ppm);
        bit near2 = near1 || (wrong ? rng.chance(600_000) : rng.chance(2 * noise_ppm));
        w1[i>>3][i&7] = near1;
        w2[i>>3][i&7] = (mode == CL_MODE_SOFT3) ? near2 : 1'b0;
      end
    endfunction

    function void default_table(cl_llr_mode_e mode);
      cl_dpi_llr_default(int'(mode), llr_table);
    endfunction

    // Any values in -7 to +7 with the usual sign per h
    function void random_table();
      for (int i = 0; i < 8; i++) begin
        int magnitude = int'(rng.range(0, 7));
        llr_table[i] = byte'((i >= 4) ? -magnitude : magnitude);
      end
    endfunction

    function void map_llr(cl_llr_mode_e mode);
      cl_dpi_llr_map(h, w1, w2, int'(mode), llr_table, keystream, llr);
    endfunction

    function int unsigned zero_count();
      return cl_dpi_zero_count(h);
    endfunction

    // Direct LLRs: value for a 0 bit of the codeword is +magnitude
    function void strong_llr(int magnitude);
      for (int unsigned i = 0; i < TbN; i++) begin
        llr[i] = byte'(codeword[i>>3][i&7] ? -magnitude : magnitude);
      end
    endfunction

    function string table_text();
      string text = "";
      foreach (llr_table[i]) text = {text, $sformatf("%s%0d", (i == 0) ? "" : " ", llr_table[i])};
      return text;
    endfunction
  endclass

  // Independent layered min-sum decoder after the decoding page, with the
  // counters the directed tests need to prove they reached their corner
  class cl_tb_ref_decoder;
    byte app[TbN];
    bit sign[CL_EDGES][CL_Z];
    byte unsigned min1[CL_LAYERS][CL_Z];
    byte unsigned min2[CL_LAYERS][CL_Z];
    byte unsigned index[CL_LAYERS][CL_Z];
    bit product[CL_LAYERS][CL_Z];
    bit layer_valid[CL_LAYERS];

    byte q[CL_MAX_LAYER_EDGES][CL_Z];
    byte read[CL_MAX_LAYER_EDGES][CL_Z];
    byte unsigned new_min1[CL_Z];
    byte unsigned new_min2[CL_Z];
    byte unsigned new_index[CL_Z];
    bit new_product[CL_Z];
    bit parity[CL_Z];

    int unsigned iterations;
    bit converged;
    cl_model_cw_t hard;

    int unsigned q_sat_high;
    int unsigned q_sat_low;
    int unsigned app_sat_high;
    int unsigned app_sat_low;
    int unsigned late_flips;
    int unsigned quiet_sign_differences;
    int unsigned zero_syndrome_run_on;
    int unsigned min_ties;

    static function int saturate(int value);
      if (value > CL_APP_MAX) return CL_APP_MAX;
      if (value < -CL_APP_MAX) return -CL_APP_MAX;
      return value;
    endfunction

    static function int normalize(int magnitude);
      return (magnitude + 2 * magnitude) >>> 2;
    endfunction

    static function int message(bit at_index, int magnitude1, int magnitude2, bit negative);
      int magnitude = at_index ? magnitude2 : magnitude1;
      return negative ? -magnitude : magnitude;
    endfunction

    // Returns {rows passed, no hard decision changed}; adds to the sign count
    function bit [1:0] run_layer(int unsigned k, ref int unsigned sign_differences);
      int unsigned start = CL_LAYER_START[k];
      int unsigned edges = CL_LAYER_EDGES[k];
      bit rows_ok = 1'b1;
      bit quiet = 1'b1;

      for (int unsigned r = 0; r < CL_Z; r++) begin
        new_min1[r] = 8'd63;
        new_min2[r] = 8'd63;
        new_index[r] = 8'd0;
        new_product[r] = 1'b0;
        parity[r] = 1'b0;
      end

      // Phase 1
      for (int unsigned p = 0; p < edges; p++) begin
        int unsigned e = start + p;
        int unsigned column = int'(CL_EDGE_COLUMN[e]);
        int unsigned shift = int'(CL_EDGE_SHIFT[e]);
        for (int unsigned r = 0; r < CL_Z; r++) begin
          int unsigned b = column * CL_Z + ((r + shift) & (CL_Z - 1));
          int read_value = int'(app[b]);
          int old = 0;
          int difference;
          int value;
          int magnitude;
          if (layer_valid[k]) begin
            old = message(index[k][r] == p, int'(min1[k][r]), int'(min2[k][r]),
                          product[k][r] ^ sign[e][r]);
          end
          difference = read_value - old;
          if (difference > CL_APP_MAX) q_sat_high++;
          if (difference < -CL_APP_MAX) q_sat_low++;
          value = saturate(difference);
          q[p][r] = byte'(value);
          read[p][r] = byte'(read_value);
          magnitude = (value < 0) ? -value : value;
          if (magnitude == int'(new_min1[r]) && p != 0) min_ties++;
          if (magnitude < int'(new_min1[r])) begin
            new_min2[r] = new_min1[r];
            new_min1[r] = 8'(magnitude);
            new_index[r] = 8'(p);
          end else if (magnitude < int'(new_min2[r])) begin
            new_min2[r] = 8'(magnitude);
          end
          new_product[r] ^= (value < 0);
          parity[r] ^= (read_value < 0);
        end
      end

      for (int unsigned r = 0; r < CL_Z; r++) begin
        if (parity[r]) rows_ok = 1'b0;
        min1[k][r] = 8'(normalize(int'(new_min1[r])));
        min2[k][r] = 8'(normalize(int'(new_min2[r])));
        index[k][r] = new_index[r];
        product[k][r] = new_product[r];
      end
      layer_valid[k] = 1'b1;

      // Phase 2
      for (int unsigned p = 0; p < edges; p++) begin
        int unsigned e = start + p;
        int unsigned column = int'(CL_EDGE_COLUMN[e]);
        int unsigned shift = int'(CL_EDGE_SHIFT[e]);
        for (int unsigned r = 0; r < CL_Z; r++) begin
          int unsigned b = column * CL_Z + ((r + shift) & (CL_Z - 1));
          int value = int'(q[p][r]);
          bit q_negative = value < 0;
          int sum = value + message(index[k][r] == p, int'(min1[k][r]), int'(min2[k][r]),
                                    product[k][r] ^ q_negative);
          int written;
          if (sum > CL_APP_MAX) app_sat_high++;
          if (sum < -CL_APP_MAX) app_sat_low++;
          written = saturate(sum);
          sign[e][r] = q_negative;
          if ((written < 0) != (read[p][r] < 0)) quiet = 1'b0;
          if (q_negative != (read[p][r] < 0)) sign_differences++;
          app[b] = byte'(written);
        end
      end
      return {rows_ok, quiet};
    endfunction

    // Syndrome of the current hard decisions
    function bit syndrome_zero();
      for (int unsigned k = 0; k < CL_LAYERS; k++) begin
        for (int unsigned r = 0; r < CL_Z; r++) parity[r] = 1'b0;
        for (int unsigned e = CL_LAYER_START[k]; e < CL_LAYER_START[k] + CL_LAYER_EDGES[k]; e++) begin
          for (int unsigned r = 0; r < CL_Z; r++) begin
            int unsigned b = int'(CL_EDGE_COLUMN[e]) * CL_Z + ((r + int'(CL_EDGE_SHIFT[e])) & (CL_Z - 1));
            parity[r] ^= (app[b] < 0);
          end
        end
        for (int unsigned r = 0; r < CL_Z; r++) if (parity[r]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void decode(input cl_model_llr_t llr, input int unsigned limit);
      iterations = 0;
      converged = 1'b0;
      {q_sat_high, q_sat_low, app_sat_high, app_sat_low} = '0;
      late_flips = 0;
      quiet_sign_differences = 0;
      zero_syndrome_run_on = 0;
      min_ties = 0;
      for (int unsigned i = 0; i < TbN; i++) app[i] = llr[i];
      for (int k = 0; k < CL_LAYERS; k++) layer_valid[k] = 1'b0;

      while (iterations < limit && !converged) begin
        bit rows_ok = 1'b1;
        bit quiet = 1'b1;
        int unsigned sign_differences = 0;
        for (int unsigned k = 0; k < CL_LAYERS; k++) begin
          bit [1:0] status = run_layer(k, sign_differences);
          rows_ok &= status[1];
          quiet &= status[0];
        end
        iterations++;
        if (rows_ok && !quiet) late_flips++;
        converged = rows_ok && quiet;
        if (converged) quiet_sign_differences = sign_differences;
        else if (syndrome_zero()) zero_syndrome_run_on++;
      end

      for (int unsigned i = 0; i < TbCwBytes; i++) hard[i] = 8'd0;
      for (int unsigned i = 0; i < TbN; i++) hard[i>>3][i&7] = app[i] < 0;
    endfunction
  endclass

  `include "cl_tb_engine_env.svh"

endpackage
