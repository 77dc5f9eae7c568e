// One-hot to index encoder
module cfl_cmd_encode #(
    parameter  int WIDTH   = 64,
    localparam int INDEX_W = $clog2(WIDTH)
) (
    input  logic [  WIDTH-1:0] i_onehot,
    output logic [INDEX_W-1:0] o_index
);

  // OR together the indices of the set bits
  always_comb begin
    o_index = '0;
    for (int position = 0; position < WIDTH; position++) begin
      if (i_onehot[position]) begin
        o_index = o_index | INDEX_W'(position);
      end
    end
  end

endmodule
