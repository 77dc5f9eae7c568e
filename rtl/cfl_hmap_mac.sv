// HMAC-SHA-256 pipes
module cfl_hmap_mac
  import cfl_pkg::*;
#(
    parameter  int PIPES         = 4,
    parameter  int ID_W          = 8,
    localparam int WORD_W        = 32,
    localparam int MESSAGE_WORDS = 4,
    localparam int MESSAGE_W     = MESSAGE_WORDS * WORD_W
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_job_valid,
    output logic                 o_job_ready,
    input  logic [MESSAGE_W-1:0] i_job_message,
    input  logic [     ID_W-1:0] i_job_id,
    output logic                 o_mac_valid,
    output logic [     ID_W-1:0] o_mac_id,
    output logic [    MAC_W-1:0] o_mac,
    output logic                 o_idle,
    input  logic                 i_rekey_valid,
    output logic                 o_rekey_ready,
    input  logic [    KEY_W-1:0] i_rekey_key,
    output logic                 o_rekey_done
);

  localparam int BYTE_W = 8;
  localparam int STATE_WORDS = 8;
  localparam int BLOCK_WORDS = 16;
  localparam int DIGEST_W = STATE_WORDS * WORD_W;
  localparam int BLOCK_W = BLOCK_WORDS * WORD_W;
  localparam int BLOCK_BYTES = BLOCK_W / BYTE_W;
  localparam int ROUNDS = 64;
  localparam int MAC_LATENCY = 2 * (ROUNDS + 1) + 2;
  localparam int REKEY_LATENCY = MAC_LATENCY;
  localparam int REKEY_PIPE = 0;

  typedef logic [WORD_W-1:0] word_t;

  // Initial hash value of FIPS 180-4, section 5.3.3
  localparam logic [DIGEST_W-1:0] SHA_IV = {
    word_t'('h6a09e667),
    word_t'('hbb67ae85),
    word_t'('h3c6ef372),
    word_t'('ha54ff53a),
    word_t'('h510e527f),
    word_t'('h9b05688c),
    word_t'('h1f83d9ab),
    word_t'('h5be0cd19)
  };

  // First round constant, and the sums h + K and d + h + K of the key's chain
  localparam int WORD_D = 3;
  localparam word_t ROUND_K0 = 'h428a2f98;
  localparam word_t KEY_CHAIN_HK = SHA_IV[WORD_W-1:0] + ROUND_K0;
  localparam word_t KEY_CHAIN_DHK = SHA_IV[DIGEST_W-1-WORD_D*WORD_W-:WORD_W] + KEY_CHAIN_HK;

  // Padding of the inner and outer blocks, each after one block of key
  localparam word_t PAD_WORD = 'h80000000;
  localparam int INNER_BITS = BLOCK_W + MESSAGE_W;
  localparam int OUTER_BITS = BLOCK_W + DIGEST_W;
  localparam int INNER_TAIL_W = BLOCK_W - MESSAGE_W;
  localparam int OUTER_TAIL_W = BLOCK_W - DIGEST_W;
  localparam logic [INNER_TAIL_W-1:0] INNER_TAIL = {PAD_WORD, (INNER_TAIL_W - WORD_W)'(INNER_BITS)};
  localparam logic [OUTER_TAIL_W-1:0] OUTER_TAIL = {PAD_WORD, (OUTER_TAIL_W - WORD_W)'(OUTER_BITS)};

  // Key pads
  localparam logic [BYTE_W-1:0] IPAD_BYTE = 'h36;
  localparam logic [BYTE_W-1:0] OPAD_BYTE = 'h5c;
  localparam logic [BLOCK_W-1:0] IPAD = {BLOCK_BYTES{IPAD_BYTE}};
  localparam logic [BLOCK_W-1:0] OPAD = {BLOCK_BYTES{OPAD_BYTE}};
  localparam word_t IPAD_WORD = IPAD[WORD_W-1:0];
  localparam word_t OPAD_WORD = OPAD[WORD_W-1:0];

  typedef enum logic [2:0] {
    BLOCK_NONE,
    BLOCK_INNER,
    BLOCK_OUTER,
    BLOCK_KEY_INNER,
    BLOCK_KEY_OUTER
  } block_e;

  block_e                 block_r        [PIPES];
  logic   [    PIPES-1:0] load_r;
  logic                   key_load_r;
  logic   [MESSAGE_W-1:0] message_r;
  logic   [     ID_W-1:0] load_id_r;
  logic   [     ID_W-1:0] id_r           [PIPES];
  logic   [ DIGEST_W-1:0] ipad_state_r;
  logic   [ DIGEST_W-1:0] opad_state_r;
  word_t                  ipad_hk_r;
  word_t                  opad_hk_r;
  word_t                  ipad_dhk_r;
  word_t                  opad_dhk_r;
  word_t                  key_hkw_r;
  word_t                  key_dhkw_r;
  logic                   mac_valid_r;
  logic   [     ID_W-1:0] mac_id_r;
  logic   [    MAC_W-1:0] mac_r;
  logic                   rekey_done_r;

  logic   [    PIPES-1:0] core_start;
  logic   [    PIPES-1:0] core_follow;
  logic   [ DIGEST_W-1:0] core_chain     [PIPES];
  logic   [  BLOCK_W-1:0] core_block     [PIPES];
  word_t                  core_start_hkw [PIPES];
  word_t                  core_start_dhkw[PIPES];
  word_t                  job_hkw;
  word_t                  job_dhkw;
  logic   [    PIPES-1:0] core_last;
  logic   [    PIPES-1:0] core_final;
  logic   [ DIGEST_W-1:0] core_digest    [PIPES];
  logic   [    PIPES-1:0] free;
  logic   [    PIPES-1:0] take;
  logic   [    PIPES-1:0] inner_end;
  logic   [    PIPES-1:0] outer_end;
  logic   [    PIPES-1:0] outer_ending;
  logic                   all_idle;
  logic                   rekey_busy;
  logic                   job_fire;
  logic                   rekey_fire;
  logic                   key_inner_end;
  logic                   key_outer_end;
  logic                   result_valid;
  logic   [     ID_W-1:0] result_id;
  logic   [    MAC_W-1:0] result_mac;

  // Find the pipes that can start a job in the next cycle
  always_comb begin
    all_idle = !key_load_r && (load_r == '0);
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      inner_end[pipe] = (block_r[pipe] == BLOCK_INNER) && core_final[pipe];
      outer_end[pipe] = (block_r[pipe] == BLOCK_OUTER) && core_final[pipe];
      outer_ending[pipe] = (block_r[pipe] == BLOCK_OUTER) && (core_last[pipe] || core_final[pipe]);
      free[pipe] = !load_r[pipe] && ((block_r[pipe] == BLOCK_NONE) || outer_ending[pipe]);
      all_idle = all_idle && (block_r[pipe] == BLOCK_NONE);
    end
    key_inner_end = (block_r[REKEY_PIPE] == BLOCK_KEY_INNER) && core_final[REKEY_PIPE];
    key_outer_end = (block_r[REKEY_PIPE] == BLOCK_KEY_OUTER) && core_final[REKEY_PIPE];
    rekey_busy = key_load_r || (block_r[REKEY_PIPE] == BLOCK_KEY_INNER) ||
                 (block_r[REKEY_PIPE] == BLOCK_KEY_OUTER);
  end

  // Hold jobs back while a rekey waits, so that the pipes drain for it
  assign o_job_ready = i_rst_n && !i_rekey_valid && !rekey_busy && (free != '0);
  assign o_idle = all_idle && !mac_valid_r;
  assign o_rekey_ready = i_rst_n && o_idle;
  assign job_fire = i_job_valid && o_job_ready;
  assign rekey_fire = i_rekey_valid && o_rekey_ready;

  // Give a job to the lowest free pipe
  always_comb begin
    logic found;
    found = 1'b0;
    take  = '0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (free[pipe] && !found) begin
        take[pipe] = job_fire;
        found = 1'b1;
      end
    end
  end

  // Register the job and the key, so that no port feeds an adder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r     <= '0;
      key_load_r <= 1'b0;
    end else begin
      load_r     <= take;
      key_load_r <= rekey_fire;
    end
  end

  // A pipe's ID changes as its job starts, because the job before may end in that cycle
  always_ff @(posedge i_clk) begin
    if (job_fire) begin
      message_r <= i_job_message;
      load_id_r <= i_job_id;
    end
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (load_r[pipe]) begin
        id_r[pipe] <= load_id_r;
      end
    end
  end

  // Sum h + K + W and d + h + K + W of a job's first round from registers only
  assign job_hkw  = ipad_hk_r + message_r[MESSAGE_W-1-:WORD_W];
  assign job_dhkw = ipad_dhk_r + message_r[MESSAGE_W-1-:WORD_W];

  // Choose each core's block
  always_comb begin
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      core_start[pipe] = load_r[pipe] || inner_end[pipe];
      core_follow[pipe] = inner_end[pipe];
      core_chain[pipe] = inner_end[pipe] ? opad_state_r : ipad_state_r;
      core_block[pipe] = inner_end[pipe] ? {DIGEST_W'(0), OUTER_TAIL} : {message_r, INNER_TAIL};
      core_start_hkw[pipe] = job_hkw;
      core_start_dhkw[pipe] = job_dhkw;
    end

    // The opad state register holds the key until the opad block starts
    if (key_load_r || key_inner_end) begin
      core_start[REKEY_PIPE] = 1'b1;
      core_chain[REKEY_PIPE] = SHA_IV;
      core_block[REKEY_PIPE] = {opad_state_r, OUTER_TAIL_W'(0)} ^ (key_load_r ? IPAD : OPAD);
      core_start_hkw[REKEY_PIPE] = key_hkw_r;
      core_start_dhkw[REKEY_PIPE] = key_dhkw_r;
    end
  end

  // Compression cores
  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
    cfl_hmap_sha u_sha (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_start       (core_start[pipe]),
        .i_follow      (core_follow[pipe]),
        .i_chain       (core_chain[pipe]),
        .i_block       (core_block[pipe]),
        .i_start_hkw   (core_start_hkw[pipe]),
        .i_start_dhkw  (core_start_dhkw[pipe]),
        .i_follow_hk   (opad_hk_r),
        .i_follow_dhk  (opad_dhk_r),
        .o_last_round  (core_last[pipe]),
        .o_digest_valid(core_final[pipe]),
        .o_digest      (core_digest[pipe])
    );
  end

  // Track the block that each core runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        block_r[pipe] <= BLOCK_NONE;
      end
    end else begin
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        if (load_r[pipe]) begin
          block_r[pipe] <= BLOCK_INNER;
        end else if (inner_end[pipe]) begin
          block_r[pipe] <= BLOCK_OUTER;
        end else if (core_final[pipe]) begin
          block_r[pipe] <= BLOCK_NONE;
        end
      end
      if (key_load_r) begin
        block_r[REKEY_PIPE] <= BLOCK_KEY_INNER;
      end else if (key_inner_end) begin
        block_r[REKEY_PIPE] <= BLOCK_KEY_OUTER;
      end
    end
  end

  // Keep the midstates
  always_ff @(posedge i_clk) begin
    if (key_inner_end) begin
      ipad_state_r <= core_digest[REKEY_PIPE];
    end
    if (rekey_fire) begin
      opad_state_r <= i_rekey_key;
    end else if (key_outer_end) begin
      opad_state_r <= core_digest[REKEY_PIPE];
    end
  end

  // Add K of round 0 to words h and d of each midstate
  // The sums trail the midstates by up to two cycles, which no job can see
  // because jobs wait for the rekey to finish.
  always_ff @(posedge i_clk) begin
    ipad_hk_r  <= ipad_state_r[WORD_W-1:0] + ROUND_K0;
    opad_hk_r  <= opad_state_r[WORD_W-1:0] + ROUND_K0;
    ipad_dhk_r <= ipad_state_r[DIGEST_W-1-WORD_D*WORD_W-:WORD_W] + ipad_hk_r;
    opad_dhk_r <= opad_state_r[DIGEST_W-1-WORD_D*WORD_W-:WORD_W] + opad_hk_r;
  end

  // Sum h + K + W of each key block's first round ahead of its start
  always_ff @(posedge i_clk) begin
    if (rekey_fire) begin
      key_hkw_r  <= KEY_CHAIN_HK + (i_rekey_key[KEY_W-1-:WORD_W] ^ IPAD_WORD);
      key_dhkw_r <= KEY_CHAIN_DHK + (i_rekey_key[KEY_W-1-:WORD_W] ^ IPAD_WORD);
    end else if (key_load_r) begin
      key_hkw_r  <= KEY_CHAIN_HK + (opad_state_r[DIGEST_W-1-:WORD_W] ^ OPAD_WORD);
      key_dhkw_r <= KEY_CHAIN_DHK + (opad_state_r[DIGEST_W-1-:WORD_W] ^ OPAD_WORD);
    end
  end

  // Pick the finished MAC, at most one pipe ends its outer block in a cycle
  always_comb begin
    result_valid = outer_end != '0;
    result_id = '0;
    result_mac = '0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (outer_end[pipe]) begin
        result_id  = result_id | id_r[pipe];
        result_mac = result_mac | core_digest[pipe][DIGEST_W-1-:MAC_W];
      end
    end
  end

  // Register the results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_valid_r  <= 1'b0;
      rekey_done_r <= 1'b0;
    end else begin
      mac_valid_r  <= result_valid;
      rekey_done_r <= key_outer_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (result_valid) begin
      mac_id_r <= result_id;
      mac_r    <= result_mac;
    end
  end

  assign o_mac_valid = mac_valid_r;
  assign o_mac_id = mac_id_r;
  assign o_mac = mac_r;
  assign o_rekey_done = rekey_done_r;

`ifndef SYNTHESIS
  if (KEY_W != DIGEST_W) begin : g_bad_key
    $error("cfl_hmap_mac: the opad state register must hold the key");
  end

  a_job_to_one_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) job_fire |-> $onehot(
      take
  ))
  else $error("cfl_hmap_mac: job taken by %b", take);

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) $onehot0(
      outer_end
  ))
  else $error("cfl_hmap_mac: pipes %b end together", outer_end);

  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (load_r != '0) |-> (load_r & (core_start & ~core_follow)) == load_r)
  else $error("cfl_hmap_mac: job for pipes %b not started", load_r);

  a_rekey_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) rekey_fire |-> all_idle && !job_fire && !o_mac_valid)
  else $error("cfl_hmap_mac: rekey taken while busy");

  a_rekey_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) rekey_fire |=> (!job_fire && !o_rekey_done) [* REKEY_LATENCY - 1] ##1 o_rekey_done)
  else
    $error("cfl_hmap_mac: job taken or rekey not done %0d cycles after the rekey", REKEY_LATENCY);

  // Delay every job and rekey by the fixed latency
  logic [MAC_LATENCY-1:0] job_history_r;
  logic [REKEY_LATENCY-1:0] rekey_history_r;
  logic [ID_W-1:0] id_history_r[MAC_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_history_r   <= '0;
      rekey_history_r <= '0;
    end else begin
      job_history_r   <= {job_history_r[MAC_LATENCY-2:0], job_fire};
      rekey_history_r <= {rekey_history_r[REKEY_LATENCY-2:0], rekey_fire};
    end
  end

  always_ff @(posedge i_clk) begin
    id_history_r[0] <= i_job_id;
    for (int cycle = 1; cycle < MAC_LATENCY; cycle++) begin
      id_history_r[cycle] <= id_history_r[cycle-1];
    end
  end

  a_result_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_mac_valid == job_history_r[MAC_LATENCY-1])
  else
    $error(
        "cfl_hmap_mac: result valid is %0b %0d cycles after the job valid was %0b",
        o_mac_valid,
        MAC_LATENCY,
        job_history_r[MAC_LATENCY-1]
    );

  a_result_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_mac_valid |-> o_mac_id == id_history_r[MAC_LATENCY-1])
  else $error("cfl_hmap_mac: result ID %0d, job ID %0d", o_mac_id, id_history_r[MAC_LATENCY-1]);

  a_rekey_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_rekey_done == rekey_history_r[REKEY_LATENCY-1])
  else
    $error(
        "cfl_hmap_mac: rekey done is %0b %0d cycles after the rekey was %0b",
        o_rekey_done,
        REKEY_LATENCY,
        rekey_history_r[REKEY_LATENCY-1]
    );
`endif

endmodule
