module rdm_front_sum #(
    parameter  int COUNT  = 16,
    parameter  int IN_W   = 16,
    localparam int LEVELS = $clog2(COUNT),
    localparam int OUT_W  = IN_W + LEVELS
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic signed [ IN_W-1:0] i_terms[COUNT],
    output logic                    o_valid,
    output logic signed [OUT_W-1:0] o_sum
);

  function automatic int level_count(input int level);
    int n;
    n = COUNT;
    for (int k = 0; k < level; k++) n = (n + 1) / 2;
    return n;
  endfunction

  // one adder level per clock
  for (genvar lv = 0; lv <= LEVELS; lv++) begin : g_level
    localparam int NODES = level_count(lv);
    localparam int NODE_W = IN_W + lv;

    logic signed [NODE_W-1:0] node_r  [NODES];
    logic                     valid_r;

    if (lv == 0) begin : g_leaf
      for (genvar i = 0; i < NODES; i++) begin : g_term
        assign node_r[i] = i_terms[i];
      end
      assign valid_r = i_valid;
    end else begin : g_add
      localparam int PREV_NODES = level_count(lv - 1);

      for (genvar i = 0; i < NODES; i++) begin : g_node
        if (2 * i + 1 < PREV_NODES) begin : g_pair
          always_ff @(posedge i_clk) begin
            node_r[i] <= NODE_W'(g_level[lv-1].node_r[2*i]) + NODE_W'(g_level[lv-1].node_r[2*i+1]);
          end
        end else begin : g_single
          always_ff @(posedge i_clk) begin
            node_r[i] <= NODE_W'(g_level[lv-1].node_r[2*i]);
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r <= 1'b0;
        end else begin
          valid_r <= g_level[lv-1].valid_r;
        end
      end
    end
  end

  assign o_sum   = g_level[LEVELS].node_r[0];
  assign o_valid = g_level[LEVELS].valid_r;

`ifndef SYNTHESIS
  initial begin
    assert (COUNT >= 2)
    else $fatal(1, "rdm_front_sum needs at least two terms");
  end

  property p_valid_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        o_valid
    );
  endproperty
  a_valid_known :
  assert property (p_valid_known);
`endif

endmodule
