// Violator search of the route engine's restore hop over one chain.
module sol_cao_restore
  import sol_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       cao_restore_start,
    input  logic       cao_restore_member,
    input  node_id_t   cao_restore_node,
    input  route_pos_t cao_restore_pos,
    input  chain_len_t cao_restore_wt,
    input  route_pos_t cao_restore_pool_first,
    output logic       restore_cao_below_violator,     // the first violator lies below the pool
    output logic       restore_cao_above_violator,     // an above-pool violator came first
    output logic       restore_cao_first_above_valid,
    output node_id_t   restore_cao_first_above_node,
    output route_pos_t restore_cao_first_above_pos,
    output logic       restore_cao_last_below_valid,
    output node_id_t   restore_cao_last_below_node,
    output route_pos_t restore_cao_last_below_pos
);

  localparam int REACH_W = CHAIN_W + 3;  // chain index, D and 2 * B

  typedef logic [REACH_W-1:0] reach_t;

  // Members come root first. Above the pool B counts the above members
  // before, below it the below members after. So a below member violates
  // when 2 * (below members up to it) + D is less than twice the final
  // count, and only the least such value before the first above violator
  // is kept.
  logic   member_above;
  reach_t index_q;
  reach_t reach;
  reach_t above_count_q;
  reach_t below_count_q;
  reach_t below_least_q;
  reach_t below_base_q;  // 2 * (below members + 1) + index
  reach_t below_value;

  assign member_above = cao_restore_pos < cao_restore_pool_first;
  assign reach = index_q + reach_t'(cao_restore_wt);
  assign below_value = below_base_q + reach_t'(cao_restore_wt);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
      above_count_q <= '0;
      below_count_q <= '0;
      below_least_q <= '1;
      below_base_q <= reach_t'(2);
      restore_cao_above_violator <= 1'b0;
      restore_cao_first_above_valid <= 1'b0;
      restore_cao_last_below_valid <= 1'b0;
    end else if (cao_restore_start) begin
      index_q <= '0;
      above_count_q <= '0;
      below_count_q <= '0;
      below_least_q <= '1;
      below_base_q <= reach_t'(2);
      restore_cao_above_violator <= 1'b0;
      restore_cao_first_above_valid <= 1'b0;
      restore_cao_last_below_valid <= 1'b0;
    end else if (cao_restore_member) begin
      index_q <= index_q + 1'b1;
      if (member_above) begin
        above_count_q <= above_count_q + 1'b1;
        below_base_q <= below_base_q + reach_t'(1);
        if ((above_count_q << 1) > reach) begin
          restore_cao_above_violator <= 1'b1;
        end
        restore_cao_first_above_valid <= 1'b1;
      end else begin
        below_count_q <= below_count_q + 1'b1;
        below_base_q <= below_base_q + reach_t'(3);
        if (!restore_cao_above_violator && below_value < below_least_q) begin
          below_least_q <= below_value;
        end
        restore_cao_last_below_valid <= 1'b1;
      end
    end
  end

  assign restore_cao_below_violator = below_least_q < (below_count_q << 1);

  // Movers: the first above-pool member and the last below-pool member
  always_ff @(posedge clk) begin
    if (cao_restore_member && member_above && !restore_cao_first_above_valid) begin
      restore_cao_first_above_node <= cao_restore_node;
      restore_cao_first_above_pos  <= cao_restore_pos;
    end
    if (cao_restore_member && !member_above) begin
      restore_cao_last_below_node <= cao_restore_node;
      restore_cao_last_below_pos  <= cao_restore_pos;
    end
  end

endmodule
