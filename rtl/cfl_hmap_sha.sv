// SHA-256 compression core
module cfl_hmap_sha #(
    localparam int WORD_W      = 32,
    localparam int STATE_WORDS = 8,
    localparam int BLOCK_WORDS = 16,
    localparam int DIGEST_W    = STATE_WORDS * WORD_W,
    localparam int BLOCK_W     = BLOCK_WORDS * WORD_W
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_start,
    input  logic                i_follow,
    input  logic [DIGEST_W-1:0] i_chain,
    input  logic [ BLOCK_W-1:0] i_block,
    input  logic [  WORD_W-1:0] i_start_hkw,
    input  logic [  WORD_W-1:0] i_start_dhkw,
    input  logic [  WORD_W-1:0] i_follow_hk,
    input  logic [  WORD_W-1:0] i_follow_dhk,
    output logic                o_last_round,
    output logic                o_digest_valid,
    output logic [DIGEST_W-1:0] o_digest
);

  localparam int ROUNDS = 64;
  localparam int ROUND_W = $clog2(ROUNDS);

  // Working variable positions
  localparam int A = 0;
  localparam int B = 1;
  localparam int C = 2;
  localparam int D = 3;
  localparam int E = 4;
  localparam int F = 5;
  localparam int G = 6;
  localparam int H = 7;

  typedef logic [WORD_W-1:0] word_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } csa_t;

  // Round constants of FIPS 180-4, section 4.2.2
  localparam word_t ROUND_K[ROUNDS] = '{
      'h428a2f98,
      'h71374491,
      'hb5c0fbcf,
      'he9b5dba5,
      'h3956c25b,
      'h59f111f1,
      'h923f82a4,
      'hab1c5ed5,
      'hd807aa98,
      'h12835b01,
      'h243185be,
      'h550c7dc3,
      'h72be5d74,
      'h80deb1fe,
      'h9bdc06a7,
      'hc19bf174,
      'he49b69c1,
      'hefbe4786,
      'h0fc19dc6,
      'h240ca1cc,
      'h2de92c6f,
      'h4a7484aa,
      'h5cb0a9dc,
      'h76f988da,
      'h983e5152,
      'ha831c66d,
      'hb00327c8,
      'hbf597fc7,
      'hc6e00bf3,
      'hd5a79147,
      'h06ca6351,
      'h14292967,
      'h27b70a85,
      'h2e1b2138,
      'h4d2c6dfc,
      'h53380d13,
      'h650a7354,
      'h766a0abb,
      'h81c2c92e,
      'h92722c85,
      'ha2bfe8a1,
      'ha81a664b,
      'hc24b8b70,
      'hc76c51a3,
      'hd192e819,
      'hd6990624,
      'hf40e3585,
      'h106aa070,
      'h19a4c116,
      'h1e376c08,
      'h2748774c,
      'h34b0bcb5,
      'h391c0cb3,
      'h4ed8aa4a,
      'h5b9cca4f,
      'h682e6ff3,
      'h748f82ee,
      'h78a5636f,
      'h84c87814,
      'h8cc70208,
      'h90befffa,
      'ha4506ceb,
      'hbef9a3f7,
      'hc67178f2
  };

  function automatic word_t rotate(word_t value, int amount);
    return (value >> amount) | (value << (WORD_W - amount));
  endfunction

  function automatic word_t big_sigma0(word_t value);
    return rotate(value, 2) ^ rotate(value, 13) ^ rotate(value, 22);
  endfunction

  function automatic word_t big_sigma1(word_t value);
    return rotate(value, 6) ^ rotate(value, 11) ^ rotate(value, 25);
  endfunction

  function automatic word_t small_sigma0(word_t value);
    return rotate(value, 7) ^ rotate(value, 18) ^ (value >> 3);
  endfunction

  function automatic word_t small_sigma1(word_t value);
    return rotate(value, 17) ^ rotate(value, 19) ^ (value >> 10);
  endfunction

  function automatic csa_t csa(word_t x, word_t y, word_t z);
    csa_t result;
    result.sum   = x ^ y ^ z;
    result.carry = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  word_t               state_r          [STATE_WORDS];
  word_t               chain_r          [STATE_WORDS];
  word_t               window_r         [BLOCK_WORDS];
  word_t               hkw_r;
  word_t               dhkw_r;
  word_t               round_k_r;
  logic  [ROUND_W-1:0] round_r;
  logic                busy_r;
  logic                final_r;

  word_t               chain_word       [STATE_WORDS];
  word_t               block_word       [BLOCK_WORDS];
  word_t               digest_word      [STATE_WORDS];
  word_t               round_a;
  word_t               round_e;
  word_t               round_hkw;
  word_t               round_dhkw;
  word_t               new_word;
  word_t               follow_hkw;
  word_t               follow_dhkw;
  word_t               start_hkw;
  word_t               start_dhkw;
  csa_t                t1_tree;
  csa_t                e_tree;
  csa_t                t2_tree;
  csa_t                a_tree;
  csa_t                hkw_tree;
  csa_t                dhkw_tree;
  csa_t                schedule_tree;
  csa_t                schedule_sum;
  csa_t                follow_tree;
  csa_t                follow_dhkw_tree;

  // Split the ports into words, word 0 in the top bits
  always_comb begin
    for (int word = 0; word < STATE_WORDS; word++) begin
      chain_word[word] = i_chain[DIGEST_W-1-word*WORD_W-:WORD_W];
    end
    for (int word = 0; word < BLOCK_WORDS; word++) begin
      block_word[word] = i_block[BLOCK_W-1-word*WORD_W-:WORD_W];
    end
  end

  // Feed forward
  always_comb begin
    for (int word = 0; word < STATE_WORDS; word++) begin
      digest_word[word] = state_r[word] + chain_r[word];
      o_digest[DIGEST_W-1-word*WORD_W-:WORD_W] = digest_word[word];
    end
  end

  // Compress T1 and T2 in carry-save form
  // Both h + K + W and d + h + K + W came from the cycle before, so that e
  // takes one carry-save level less than a.
  always_comb begin
    t1_tree =
        csa(hkw_r, big_sigma1(state_r[E]), (state_r[E] & state_r[F]) ^ (~state_r[E] & state_r[G]));
    e_tree =
        csa(dhkw_r, big_sigma1(state_r[E]), (state_r[E] & state_r[F]) ^ (~state_r[E] & state_r[G]));
    t2_tree = csa(t1_tree.sum, t1_tree.carry, big_sigma0(state_r[A]));
    a_tree = csa(
      t2_tree.sum,
      t2_tree.carry,
      (state_r[A] & state_r[B]) ^ (state_r[A] & state_r[C]) ^ (state_r[B] & state_r[C])
    );
    round_a = a_tree.sum + a_tree.carry;
    round_e = e_tree.sum + e_tree.carry;
  end

  // Look up K of the next round a cycle early, which keeps the table off the adder
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      round_k_r <= ROUND_K[1];
    end else if (busy_r) begin
      round_k_r <= ROUND_K[round_r+ROUND_W'(2)];
    end
  end

  // Sum h + K + W and d + h + K + W of the next round, whose h is this
  // round's g and whose d is this round's c
  always_comb begin
    hkw_tree   = csa(state_r[G], round_k_r, window_r[1]);
    round_hkw  = hkw_tree.sum + hkw_tree.carry;
    dhkw_tree  = csa(hkw_tree.sum, hkw_tree.carry, state_r[C]);
    round_dhkw = dhkw_tree.sum + dhkw_tree.carry;
  end

  // Extend the message schedule by one word
  always_comb begin
    schedule_tree = csa(small_sigma1(window_r[14]), window_r[9], small_sigma0(window_r[1]));
    schedule_sum = csa(schedule_tree.sum, schedule_tree.carry, window_r[0]);
    new_word = schedule_sum.sum + schedule_sum.carry;
  end

  // Sum h + K + W and d + h + K + W of round 0 on a follow-on block, whose W0
  // is the digest's first word. The parent supplies both sums for any other
  // block. Every operand comes from a register and the block select acts
  // after the adders, because a ripple adder fills most of the cycle.
  always_comb begin
    follow_tree  = csa(i_follow_hk, state_r[A], chain_r[A]);
    follow_hkw   = follow_tree.sum + follow_tree.carry;
    follow_dhkw_tree = csa(i_follow_dhk, state_r[A], chain_r[A]);
    follow_dhkw  = follow_dhkw_tree.sum + follow_dhkw_tree.carry;
    start_hkw    = i_follow ? follow_hkw : i_start_hkw;
    start_dhkw   = i_follow ? follow_dhkw : i_start_dhkw;
  end

  // Advance the round
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      final_r <= 1'b0;
      round_r <= '0;
    end else if (i_start) begin
      busy_r  <= 1'b1;
      final_r <= 1'b0;
      round_r <= '0;
    end else if (busy_r) begin
      round_r <= round_r + ROUND_W'(1);
      if (round_r == ROUND_W'(ROUNDS - 1)) begin
        busy_r  <= 1'b0;
        final_r <= 1'b1;
      end
    end else begin
      final_r <= 1'b0;
    end
  end

  // Load a block or run one round
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      state_r <= chain_word;
      chain_r <= chain_word;
      hkw_r   <= start_hkw;
      dhkw_r  <= start_dhkw;
      for (int word = 0; word < BLOCK_WORDS; word++) begin
        window_r[word] <= (i_follow && (word < STATE_WORDS)) ? digest_word[word] : block_word[word];
      end
    end else if (busy_r) begin
      state_r[A] <= round_a;
      state_r[B] <= state_r[A];
      state_r[C] <= state_r[B];
      state_r[D] <= state_r[C];
      state_r[E] <= round_e;
      state_r[F] <= state_r[E];
      state_r[G] <= state_r[F];
      state_r[H] <= state_r[G];
      hkw_r <= round_hkw;
      dhkw_r <= round_dhkw;
      for (int word = 0; word < BLOCK_WORDS - 1; word++) begin
        window_r[word] <= window_r[word+1];
      end
      window_r[BLOCK_WORDS-1] <= new_word;
    end
  end

  assign o_last_round   = busy_r && (round_r == ROUND_W'(ROUNDS - 1));
  assign o_digest_valid = final_r;

`ifndef SYNTHESIS
  a_start_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_start |-> !busy_r)
  else $error("cfl_hmap_sha: block started during the rounds");

  a_follow_in_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_follow |-> i_start && final_r)
  else $error("cfl_hmap_sha: follow-on block outside the feed-forward cycle");

  a_start_hkw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_start && !i_follow |-> i_start_hkw == chain_word[H] + ROUND_K[0] + block_word[0])
  else $error("cfl_hmap_sha: round 0 sum %h does not match the block", i_start_hkw);

  a_start_dhkw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_start && !i_follow |-> i_start_dhkw == chain_word[D] + i_start_hkw)
  else $error("cfl_hmap_sha: round 0 sum %h with d does not match the block", i_start_dhkw);

  a_follow_dhk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_start && i_follow |-> i_follow_dhk == chain_word[D] + i_follow_hk)
  else $error("cfl_hmap_sha: follow-on chain sum %h with d does not match the chain", i_follow_dhk);

  a_follow_hk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_start && i_follow |-> i_follow_hk == chain_word[H] + ROUND_K[0])
  else $error("cfl_hmap_sha: follow-on chain sum %h does not match the chain", i_follow_hk);

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_start |-> ##(ROUNDS+1) final_r)
  else $error("cfl_hmap_sha: digest not ready %0d cycles after the start", ROUNDS + 1);

  a_final_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) final_r |-> !busy_r ##1 !final_r)
  else $error("cfl_hmap_sha: feed-forward cycle held");
`endif

endmodule
