// Behavioral HMAC pipes for the host-map unit bench
module cfl_hmap_mac
  import cfl_pkg::*;
#(
    parameter int PIPES = 4,
    parameter int ID_W  = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_job_valid,
    output logic             o_job_ready,
    input  logic [    127:0] i_job_message,
    input  logic [ ID_W-1:0] i_job_id,
    output logic             o_mac_valid,
    output logic [ ID_W-1:0] o_mac_id,
    output logic [MAC_W-1:0] o_mac,
    output logic             o_idle,
    input  logic             i_rekey_valid,
    output logic             o_rekey_ready,
    input  logic [KEY_W-1:0] i_rekey_key,
    output logic             o_rekey_done
);

  // Cycles from job to result, two blocks of 65 rounds each unless the test
  // shortens it before reset
  int latency = 130;
  localparam int REKEY_LATENCY = 130;

  logic [    255:0] inner_mid_r;
  logic [    255:0] outer_mid_r;
  int               busy_r      [PIPES];
  logic [ ID_W-1:0] id_r        [PIPES];
  logic [MAC_W-1:0] mac_r       [PIPES];
  int               rekey_r;
  logic             any_free;
  /* verilator lint_off UNUSEDSIGNAL */
  int               free_pipe;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] rotr(input logic [31:0] x, input int n);
    return (x >> n) | (x << (32 - n));
  endfunction

  function automatic logic [255:0] compress(input logic [255:0] state, input logic [511:0] block);
    logic [31:0] k[64] = '{
        32'h428a2f98,
        32'h71374491,
        32'hb5c0fbcf,
        32'he9b5dba5,
        32'h3956c25b,
        32'h59f111f1,
        32'h923f82a4,
        32'hab1c5ed5,
        32'hd807aa98,
        32'h12835b01,
        32'h243185be,
        32'h550c7dc3,
        32'h72be5d74,
        32'h80deb1fe,
        32'h9bdc06a7,
        32'hc19bf174,
        32'he49b69c1,
        32'hefbe4786,
        32'h0fc19dc6,
        32'h240ca1cc,
        32'h2de92c6f,
        32'h4a7484aa,
        32'h5cb0a9dc,
        32'h76f988da,
        32'h983e5152,
        32'ha831c66d,
        32'hb00327c8,
        32'hbf597fc7,
        32'hc6e00bf3,
        32'hd5a79147,
        32'h06ca6351,
        32'h14292967,
        32'h27b70a85,
        32'h2e1b2138,
        32'h4d2c6dfc,
        32'h53380d13,
        32'h650a7354,
        32'h766a0abb,
        32'h81c2c92e,
        32'h92722c85,
        32'ha2bfe8a1,
        32'ha81a664b,
        32'hc24b8b70,
        32'hc76c51a3,
        32'hd192e819,
        32'hd6990624,
        32'hf40e3585,
        32'h106aa070,
        32'h19a4c116,
        32'h1e376c08,
        32'h2748774c,
        32'h34b0bcb5,
        32'h391c0cb3,
        32'h4ed8aa4a,
        32'h5b9cca4f,
        32'h682e6ff3,
        32'h748f82ee,
        32'h78a5636f,
        32'h84c87814,
        32'h8cc70208,
        32'h90befffa,
        32'ha4506ceb,
        32'hbef9a3f7,
        32'hc67178f2
    };
    logic [31:0] w[64];
    logic [31:0] h[8];
    logic [31:0] a, b, c, d, e, f, g, hh, t1, t2, s0, s1;
    for (int i = 0; i < 16; i++) w[i] = block[511-32*i-:32];
    for (int i = 16; i < 64; i++) begin
      s0   = rotr(w[i-15], 7) ^ rotr(w[i-15], 18) ^ (w[i-15] >> 3);
      s1   = rotr(w[i-2], 17) ^ rotr(w[i-2], 19) ^ (w[i-2] >> 10);
      w[i] = w[i-16] + s0 + w[i-7] + s1;
    end
    for (int i = 0; i < 8; i++) h[i] = state[255-32*i-:32];
    a  = h[0];
    b  = h[1];
    c  = h[2];
    d  = h[3];
    e  = h[4];
    f  = h[5];
    g  = h[6];
    hh = h[7];
    for (int i = 0; i < 64; i++) begin
      s1 = rotr(e, 6) ^ rotr(e, 11) ^ rotr(e, 25);
      t1 = hh + s1 + ((e & f) ^ (~e & g)) + k[i] + w[i];
      s0 = rotr(a, 2) ^ rotr(a, 13) ^ rotr(a, 22);
      t2 = s0 + ((a & b) ^ (a & c) ^ (b & c));
      hh = g;
      g  = f;
      f  = e;
      e  = d + t1;
      d  = c;
      c  = b;
      b  = a;
      a  = t1 + t2;
    end
    return {h[0] + a, h[1] + b, h[2] + c, h[3] + d, h[4] + e, h[5] + f, h[6] + g, h[7] + hh};
  endfunction

  localparam logic [255:0] IV = {
    32'h6a09e667,
    32'hbb67ae85,
    32'h3c6ef372,
    32'ha54ff53a,
    32'h510e527f,
    32'h9b05688c,
    32'h1f83d9ab,
    32'h5be0cd19
  };

  function automatic logic [MAC_W-1:0] hmac(input logic [127:0] message);
    logic [255:0] inner;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [255:0] outer;
    /* verilator lint_on UNUSEDSIGNAL */
    inner = compress(inner_mid_r, {message, 8'h80, 312'd0, 64'd640});
    outer = compress(outer_mid_r, {inner, 8'h80, 184'd0, 64'd768});
    return outer[255-:MAC_W];
  endfunction

  always_comb begin
    any_free  = 1'b0;
    free_pipe = 0;
    for (int pipe = PIPES - 1; pipe >= 0; pipe--) begin
      if (busy_r[pipe] == 0) begin
        any_free  = 1'b1;
        free_pipe = pipe;
      end
    end
  end

  assign o_job_ready   = i_rst_n && any_free && (rekey_r == 0);
  assign o_rekey_ready = i_rst_n && o_idle;

  always_comb begin
    o_idle = rekey_r == 0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      if (busy_r[pipe] != 0) o_idle = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int pipe = 0; pipe < PIPES; pipe++) busy_r[pipe] <= 0;
      rekey_r      <= 0;
      o_mac_valid  <= 1'b0;
      o_rekey_done <= 1'b0;
    end else begin
      o_mac_valid  <= 1'b0;
      o_rekey_done <= 1'b0;
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        if (busy_r[pipe] == 1) begin
          o_mac_valid <= 1'b1;
          o_mac_id    <= id_r[pipe];
          o_mac       <= mac_r[pipe];
        end
        if (busy_r[pipe] != 0) busy_r[pipe] <= busy_r[pipe] - 1;
      end
      if (i_job_valid && o_job_ready) begin
        busy_r[free_pipe] <= latency;
        id_r[free_pipe]   <= i_job_id;
        mac_r[free_pipe]  <= hmac(i_job_message);
      end
      if (rekey_r == 1) o_rekey_done <= 1'b1;
      if (rekey_r != 0) rekey_r <= rekey_r - 1;
      if (i_rekey_valid && o_rekey_ready) begin
        rekey_r     <= REKEY_LATENCY;
        inner_mid_r <= compress(IV, {i_rekey_key, 256'd0} ^ {64{8'h36}});
        outer_mid_r <= compress(IV, {i_rekey_key, 256'd0} ^ {64{8'h5c}});
      end
    end
  end

endmodule
