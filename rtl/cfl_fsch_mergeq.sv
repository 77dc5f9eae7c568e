// Merging read queue
module cfl_fsch_mergeq #(
    parameter int DEPTH  = 16,
    parameter int KEY_W  = 21,
    parameter int POS_W  = 4,
    parameter int DATA_W = 18
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_push,
    input  logic [ KEY_W-1:0]             i_push_key,
    input  logic [ POS_W-1:0]             i_push_pos,
    input  logic [DATA_W-1:0]             i_push_data,
    output logic                          o_room,
    output logic                          o_any,
    output logic [ KEY_W-1:0]             o_head_key,
    output logic [ DEPTH-1:0]             o_select,
    output logic [ DEPTH-1:0][ POS_W-1:0] o_pos,
    output logic [ DEPTH-1:0][DATA_W-1:0] o_data,
    input  logic [ DEPTH-1:0]             i_remove
);

  logic [DEPTH-1:0] valid_r;
  logic [DEPTH-1:0] valid_nxt;
  logic [DEPTH-1:0][DEPTH-1:0] older_r;
  logic [DEPTH-1:0][DEPTH-1:0] older_nxt;
  logic [DEPTH-1:0][KEY_W-1:0] key_r;
  logic [DEPTH-1:0][POS_W-1:0] pos_r;
  logic [DEPTH-1:0][DATA_W-1:0] data_r;

  logic [DEPTH-1:0] free_slot;
  logic [DEPTH-1:0] head;
  logic [DEPTH-1:0] match;

  // Pick the lowest free slot
  always_comb begin
    free_slot = '0;
    for (int slot = DEPTH - 1; slot >= 0; slot--) begin
      if (!valid_r[slot]) begin
        free_slot = '0;
        free_slot[slot] = 1'b1;
      end
    end
  end

  // Find the oldest entry and its page
  always_comb begin
    o_head_key = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      head[slot] = valid_r[slot];
      for (int other = 0; other < DEPTH; other++) begin
        if (valid_r[other] && older_r[other][slot]) begin
          head[slot] = 1'b0;
        end
      end
      if (head[slot]) begin
        o_head_key = o_head_key | key_r[slot];
      end
    end
  end

  // Select the oldest entry of each position on the head page
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      match[slot] = valid_r[slot] && (key_r[slot] == o_head_key);
    end
    for (int slot = 0; slot < DEPTH; slot++) begin
      o_select[slot] = match[slot];
      for (int other = 0; other < DEPTH; other++) begin
        if (match[other] && older_r[other][slot] && (pos_r[other] == pos_r[slot])) begin
          o_select[slot] = 1'b0;
        end
      end
    end
  end

  // Insert and remove entries
  always_comb begin
    valid_nxt = valid_r & ~i_remove;
    older_nxt = older_r;
    if (i_push) begin
      valid_nxt = valid_nxt | free_slot;
      for (int row = 0; row < DEPTH; row++) begin
        for (int column = 0; column < DEPTH; column++) begin
          if (free_slot[column]) begin
            older_nxt[row][column] = valid_r[row];
          end else if (free_slot[row]) begin
            older_nxt[row][column] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      older_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      older_r <= older_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (i_push && free_slot[slot]) begin
        key_r[slot]  <= i_push_key;
        pos_r[slot]  <= i_push_pos;
        data_r[slot] <= i_push_data;
      end
    end
  end

  assign o_room = !(&valid_r);
  assign o_any  = |valid_r;
  assign o_pos  = pos_r;
  assign o_data = data_r;

`ifndef SYNTHESIS
  // Check the age order and the distinct positions of a selection
  logic age_consistent;
  logic select_distinct;

  always_comb begin
    age_consistent  = 1'b1;
    select_distinct = 1'b1;
    for (int row = 0; row < DEPTH; row++) begin
      if (older_r[row][row]) begin
        age_consistent = 1'b0;
      end
      for (int column = 0; column < DEPTH; column++) begin
        if (row != column && valid_r[row] && valid_r[column]
            && (older_r[row][column] == older_r[column][row])) begin
          age_consistent = 1'b0;
        end
        if (row != column && o_select[row] && o_select[column]
            && (pos_r[row] == pos_r[column])) begin
          select_distinct = 1'b0;
        end
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) i_push |-> o_room);
  a_remove_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (i_remove & ~valid_r) == '0);
  a_one_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_any |-> $onehot(
      head
  ));
  a_head_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (head & ~o_select) == '0);
  a_select_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) (o_select & ~valid_r) == '0);
  a_age_total_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) age_consistent);
  a_select_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) select_distinct);
`endif

endmodule
