// Leading-zero counter

module tmq_lzc #(
    parameter  int unsigned WIDTH   = 36,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] value_i,
    output logic [COUNT_W-1:0] count_o,
    output logic               zero_o
);

  localparam int unsigned LEVELS = $clog2(WIDTH + 1);
  localparam int unsigned LEAVES = 1 << LEVELS;

  // A one just below the operand stops the count at WIDTH for a zero value.
  localparam int unsigned PAD_W = LEAVES - WIDTH;

  logic [LEAVES-1:0] padded;
  logic [LEVELS-1:0][LEAVES-1:0] empty;
  logic [LEVELS:0][LEAVES-1:0][LEVELS-1:0] count;

  assign padded = {value_i, 1'b1, {(PAD_W - 1) {1'b0}}};

  // Leaves, node 0 at the most significant bit
  for (genvar node = 0; node < LEAVES; node++) begin : g_leaf
    assign empty[0][node] = !padded[LEAVES-1-node];
    assign count[0][node] = '0;
  end

  // Merge pairs, upper half first
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> (level + 1);
    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level + 1 < LEVELS) begin : g_empty
        assign empty[level+1][node] = empty[level][2*node] && empty[level][2*node+1];
      end
      assign count[level+1][node] = empty[level][2*node]
          ? (count[level][2*node+1] | LEVELS'(1 << level)) : count[level][2*node];
    end
    for (genvar node = NODES; node < LEAVES; node++) begin : g_unused
      if (level + 1 < LEVELS) begin : g_empty
        assign empty[level+1][node] = 1'b0;
      end
      assign count[level+1][node] = '0;
    end
  end

  assign count_o = count[LEVELS][0];
  assign zero_o  = (value_i == '0);

endmodule
