// First matching entry of one bank, with pair and quad combining.
module sol_prio_bank #(
    parameter int BANK_ROWS = sol_pkg::BANK_ROWS
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic              [BANK_ROWS-1:0] bank_prio_match_q6,
    input  logic                              bankmap_prio_assigned_q6,
    input  sol_pkg::table_e                   bankmap_prio_table_q6,
    output logic                              encoder_merge_hit_q7,
    output sol_pkg::row_idx_t                 encoder_merge_row_q7
);
  localparam int LANES = sol_pkg::MAX_GROUP;
  localparam int LANE_W = $clog2(LANES);
  localparam int QUADS = BANK_ROWS / LANES;
  localparam int QUAD_IDX_W = sol_pkg::ROW_IDX_W - LANE_W;
  localparam int NODES = 2 * QUADS - 1;

  if (QUADS < 1 || (QUADS & (QUADS - 1)) != 0 || BANK_ROWS > 2 ** sol_pkg::ROW_IDX_W) begin : gen_rows_check
    $error("BANK_ROWS must be four times a power of two and fit the row index");
  end

  logic [1:0] width_log2;

  assign width_log2 = sol_pkg::table_width_log2(bankmap_prio_table_q6);

  // FIRST MATCH IN EACH QUAD
  // Nodes form a heap: node n has children 2n+1 and 2n+2, and the quads are
  // the leaves from node QUADS-1 on, in row order.
  logic [NODES-1:0] node_hit;
  sol_pkg::row_idx_t node_row[NODES];

  for (genvar quad = 0; quad < QUADS; quad++) begin : gen_quad
    logic [LANES-1:0] match;
    logic [1:0] pair_match;
    logic quad_hit;
    logic [LANE_W-1:0] offset;

    assign match = bank_prio_match_q6[quad*LANES+:LANES];
    assign pair_match[0] = match[0] && match[1];
    assign pair_match[1] = match[2] && match[3];

    always_comb begin
      case (width_log2)
        2'd0: begin
          quad_hit = |match;
          if (match[0]) begin
            offset = 2'd0;
          end else if (match[1]) begin
            offset = 2'd1;
          end else if (match[2]) begin
            offset = 2'd2;
          end else begin
            offset = 2'd3;
          end
        end
        2'd1: begin
          quad_hit = |pair_match;
          offset   = pair_match[0] ? 2'd0 : 2'd2;
        end
        default: begin
          quad_hit = &match;
          offset   = 2'd0;
        end
      endcase
    end

    assign node_hit[QUADS-1+quad] = quad_hit;
    assign node_row[QUADS-1+quad] = {QUAD_IDX_W'(quad), offset};
  end

  // LOWEST MATCHING QUAD
  for (genvar node = 0; node < QUADS - 1; node++) begin : gen_node
    assign node_hit[node] = node_hit[2*node+1] || node_hit[2*node+2];
    assign node_row[node] = node_hit[2*node+1] ? node_row[2*node+1] : node_row[2*node+2];
  end

  // BANK RESULT REGISTER
  logic bank_hit;

  assign bank_hit = bankmap_prio_assigned_q6 && node_hit[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encoder_merge_hit_q7 <= 1'b0;
    end else begin
      encoder_merge_hit_q7 <= bank_hit;
    end
  end

  // The row loads on a hit only, because it means nothing without the hit bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encoder_merge_row_q7 <= '0;
    end else if (bank_hit) begin
      encoder_merge_row_q7 <= node_row[0];
    end
  end

endmodule
