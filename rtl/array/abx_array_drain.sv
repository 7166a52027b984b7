// Pipelined OR tree

module abx_array_drain #(
    parameter int unsigned N     = 32,
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data [N],
    output logic [WIDTH-1:0] o_data
);

  localparam int unsigned RADIX = abx_array_pkg::OR_RADIX;

  // Nodes at a level
  function automatic int unsigned level_width(input int unsigned level);
    int unsigned width;
    width = N;
    for (int unsigned l = 0; l < level; l++) begin
      width = (width + RADIX - 1) / RADIX;
    end
    return width;
  endfunction

  localparam int unsigned LEVELS = abx_array_pkg::or_tree_levels(N);

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = level_width(level);
    logic [WIDTH-1:0] node[NODES];

    if (level == 0) begin : g_leaf
      for (genvar i = 0; i < NODES; i++) begin : g_in
        assign node[i] = i_data[i];
      end
    end else begin : g_inner
      localparam int unsigned BELOW = level_width(level - 1);
      for (genvar i = 0; i < NODES; i++) begin : g_node
        localparam int unsigned FIRST = i * RADIX;
        localparam int unsigned COUNT = (BELOW - FIRST < RADIX) ? BELOW - FIRST : RADIX;
        logic [WIDTH-1:0] merged;
        logic [WIDTH-1:0] node_r;

        // Merge up to four children
        always_comb begin
          merged = '0;
          for (int unsigned c = 0; c < COUNT; c++) begin
            merged = merged | g_level[level-1].node[FIRST+c];
          end
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            node_r <= '0;
          end else begin
            node_r <= merged;
          end
        end

        assign node[i] = node_r;
      end
    end
  end

  assign o_data = g_level[LEVELS].node[0];

endmodule
