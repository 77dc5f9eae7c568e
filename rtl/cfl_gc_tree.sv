// Tournament tree over superblock keys
module cfl_gc_tree #(
    parameter int LEAVES = 1024,
    parameter int KEY_W  = 19
) (
    input logic i_clk,
    input logic i_rst_n,

    // Initialization after reset
    input logic                        i_sweep,
    input logic [$clog2(LEAVES)-2 : 0] i_sweep_index,

    // Leaf change with the current key of its sibling
    input logic                        i_walk_valid,
    input logic [$clog2(LEAVES)-1 : 0] i_walk_leaf,
    input logic [         KEY_W-1 : 0] i_walk_key,
    input logic [         KEY_W-1 : 0] i_walk_sibling_key,

    // Smallest key, lowest leaf on a tie
    output logic [         KEY_W-1 : 0] o_root_key,
    output logic [$clog2(LEAVES)-1 : 0] o_root_leaf
);

  localparam int LEVELS = $clog2(LEAVES);

  if (LEAVES < 4 || (2 ** LEVELS) != LEAVES) begin : g_bad_leaves
    $error("cfl_gc_tree needs a power of two of at least 4 leaves");
  end

  // Stage k holds the walk's own node at level k and meets its sibling there
  logic [LEVELS-1:0] stage_valid;
  logic [LEVELS-1:0] stage_leaf[LEVELS];
  logic [KEY_W-1:0] stage_key[LEVELS];
  logic [LEVELS-1:0] stage_winner[LEVELS];
  logic [KEY_W-1:0] sibling_key[LEVELS];
  logic [LEVELS-1:0] sibling_winner[LEVELS];
  logic [KEY_W-1:0] parent_key[LEVELS];
  logic [LEVELS-1:0] parent_winner[LEVELS];

  logic [LEVELS-2:0] valid_r;
  logic [LEVELS-1:0] leaf_r[LEVELS-1];
  logic [KEY_W-1:0] key_r[LEVELS-1];
  logic [LEVELS-1:0] winner_r[LEVELS-1];

  logic [KEY_W-1:0] root_key_r;
  logic [LEVELS-1:0] root_leaf_r;

  // Take the leaf level from the caller
  assign stage_valid[0] = i_walk_valid;
  assign stage_leaf[0] = i_walk_leaf;
  assign stage_key[0] = i_walk_key;
  assign stage_winner[0] = i_walk_leaf;
  assign sibling_key[0] = i_walk_sibling_key;
  assign sibling_winner[0] = i_walk_leaf ^ LEVELS'(1);

  // Keep each level above the leaves in its own RAM. A node stores its key
  // and the winner's offset inside the node's subtree. Stage k-1 writes its
  // parent and reads the parent's sibling in the same cycle, so a walk one
  // cycle behind reads a level only after the walk ahead has written it.
  for (genvar k = 1; k < LEVELS; k++) begin : g_level
    localparam int DEPTH = LEAVES >> k;
    localparam int ADDR_W = LEVELS - k;
    localparam int WIDTH = KEY_W + k;

    logic [ADDR_W-1:0] node;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;

    assign node = ADDR_W'(stage_leaf[k-1] >> k);
    assign wdata = i_sweep ? {{KEY_W{1'b1}}, {k{1'b0}}} :
        {parent_key[k-1], parent_winner[k-1][k-1:0]};

    cfl_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (stage_valid[k-1]),
        .i_raddr(node ^ ADDR_W'(1)),
        .o_rdata(rdata),
        .i_we   (i_sweep || stage_valid[k-1]),
        .i_waddr(i_sweep ? i_sweep_index[ADDR_W-1:0] : node),
        .i_wdata(wdata)
    );

    assign stage_valid[k] = valid_r[k-1];
    assign stage_leaf[k] = leaf_r[k-1];
    assign stage_key[k] = key_r[k-1];
    assign stage_winner[k] = winner_r[k-1];
    assign sibling_key[k] = rdata[WIDTH-1:k];
    assign sibling_winner[k] = (((stage_leaf[k] >> k) ^ LEVELS'(1)) << k) | LEVELS'(rdata[k-1:0]);
  end

  // Play each match. The left child covers the lower leaves, so it wins a tie.
  always_comb begin
    for (int k = 0; k < LEVELS; k++) begin
      logic take_sibling;
      if (stage_leaf[k][k]) begin
        take_sibling = sibling_key[k] <= stage_key[k];
      end else begin
        take_sibling = sibling_key[k] < stage_key[k];
      end
      parent_key[k] = take_sibling ? sibling_key[k] : stage_key[k];
      parent_winner[k] = take_sibling ? sibling_winner[k] : stage_winner[k];
    end
  end

  // Advance the walks
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LEVELS - 1; k++) begin
      leaf_r[k]   <= stage_leaf[k];
      key_r[k]    <= parent_key[k];
      winner_r[k] <= parent_winner[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      root_key_r  <= '1;
      root_leaf_r <= '0;
    end else begin
      valid_r <= stage_valid[LEVELS-2:0];
      if (i_sweep) begin
        root_key_r  <= '1;
        root_leaf_r <= '0;
      end else if (stage_valid[LEVELS-1]) begin
        root_key_r  <= parent_key[LEVELS-1];
        root_leaf_r <= parent_winner[LEVELS-1];
      end
    end
  end

  assign o_root_key  = root_key_r;
  assign o_root_leaf = root_leaf_r;

`ifndef SYNTHESIS
  logic [KEY_W-1:0] shadow_r[LEAVES];
  logic [KEY_W-1:0] shadow_min_key;
  logic [LEVELS-1:0] shadow_min_leaf;

  // Mirror every leaf key that a walk has presented
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sweep) begin
      for (int i = 0; i < LEAVES; i++) begin
        shadow_r[i] <= '1;
      end
    end else if (i_walk_valid) begin
      shadow_r[i_walk_leaf] <= i_walk_key;
      shadow_r[i_walk_leaf^LEVELS'(1)] <= i_walk_sibling_key;
    end
  end

  always_comb begin
    shadow_min_key  = shadow_r[0];
    shadow_min_leaf = '0;
    for (int i = 1; i < LEAVES; i++) begin
      if (shadow_r[i] < shadow_min_key) begin
        shadow_min_key  = shadow_r[i];
        shadow_min_leaf = LEVELS'(i);
      end
    end
  end

  // Once no walk is above the leaves, the root is the smallest mirrored key
  a_root_is_minimum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !i_sweep &&
      (valid_r == '0) |-> (root_key_r == shadow_min_key) && (root_leaf_r == shadow_min_leaf))
  else
    $error(
        "cfl_gc_tree: root %0d (key %0h) is not the minimum %0d (key %0h)",
        root_leaf_r,
        root_key_r,
        shadow_min_leaf,
        shadow_min_key
    );

  a_walk_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_walk_valid |-> !$isunknown(
      {i_walk_leaf, i_walk_key, i_walk_sibling_key}
  ))
  else $error("cfl_gc_tree: walk with unknown leaf or key");

  a_no_walk_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_sweep |-> !i_walk_valid)
  else $error("cfl_gc_tree: walk during the sweep");
`endif

endmodule
