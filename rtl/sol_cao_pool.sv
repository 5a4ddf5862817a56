// Pool bounds and route counts of the two route tables.
module sol_cao_pool
  import sol_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             cao_pool_renumber_valid,
    input  renumber_t        cao_pool_renumber,
    input  logic             cao_pool_table_r6,
    input  logic             cao_pool_update,
    input  logic             cao_pool_hop,             // the restore hop moves the hole
    input  logic             cao_pool_insert,
    input  logic             cao_pool_hole_above,
    input  logic             cao_pool_side_above,
    output route_pos_t       pool_cao_first,
    output route_pos_t       pool_cao_end,
    output route_pos_t [1:0] pool_cao_first_all,       // R4, R6
    output route_pos_t [1:0] pool_cao_end_all,
    output logic       [1:0] pool_cao_table_used       // R4, R6
);

  localparam int ROUTE_COUNT_W = ROUTE_POS_W;

  // Entries in one bank of each table
  localparam route_pos_t [1:0] BANK_ENTRIES = {
    route_pos_t'(BANK_ROWS / 2), route_pos_t'(BANK_ROWS)
  };

  // POOL
  // A bank that joins or leaves the table moves the pool end and every
  // position past it by one bank of entries, and pool_first stays. A dropped
  // table is left with no entry and no bank.
  route_pos_t [1:0] pool_first_q;
  route_pos_t [1:0] pool_end_q;
  logic             pool_first_up;
  logic             pool_first_down;
  logic             pool_end_up;
  logic             pool_end_down;

  assign pool_cao_first = pool_first_q[cao_pool_table_r6];
  assign pool_cao_end = pool_end_q[cao_pool_table_r6];
  assign pool_cao_first_all = pool_first_q;
  assign pool_cao_end_all = pool_end_q;

  // Above: the hole or the route goes to or leaves the upper side.
  always_comb begin
    pool_first_up = 1'b0;
    pool_first_down = 1'b0;
    pool_end_up = 1'b0;
    pool_end_down = 1'b0;
    if (cao_pool_hop) begin
      pool_first_down = cao_pool_hole_above;
      pool_end_down = cao_pool_hole_above;
      pool_first_up = !cao_pool_hole_above;
      pool_end_up = !cao_pool_hole_above;
    end else if (cao_pool_insert) begin
      pool_first_up = cao_pool_side_above;
      pool_end_down = !cao_pool_side_above;
    end else begin
      pool_first_down = cao_pool_hole_above;
      pool_end_up = !cao_pool_hole_above;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_first_q <= '0;
      pool_end_q   <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (cao_pool_renumber_valid && cao_pool_renumber.drop[index]) begin
          pool_first_q[index] <= '0;
          pool_end_q[index]   <= '0;
        end else if (cao_pool_renumber_valid && cao_pool_renumber.en[index]) begin
          if (cao_pool_renumber.grow[index]) begin
            pool_end_q[index] <= pool_end_q[index] + BANK_ENTRIES[index];
          end else begin
            pool_end_q[index] <= pool_end_q[index] - BANK_ENTRIES[index];
          end
        end else if (cao_pool_update && cao_pool_table_r6 == 1'(index)) begin
          if (pool_first_up) begin
            pool_first_q[index] <= pool_first_q[index] + 1'b1;
          end else if (pool_first_down) begin
            pool_first_q[index] <= pool_first_q[index] - 1'b1;
          end
          if (pool_end_up) begin
            pool_end_q[index] <= pool_end_q[index] + 1'b1;
          end else if (pool_end_down) begin
            pool_end_q[index] <= pool_end_q[index] - 1'b1;
          end
        end
      end
    end
  end

  // ROUTE COUNTS
  logic [1:0][ROUTE_COUNT_W-1:0] routes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      routes_q <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (cao_pool_renumber_valid && cao_pool_renumber.drop[index]) begin
          routes_q[index] <= '0;
        end else if (cao_pool_update && !cao_pool_hop && cao_pool_table_r6 == 1'(index)) begin
          routes_q[index] <= (cao_pool_insert) ? routes_q[index] + 1'b1 : routes_q[index] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      pool_cao_table_used[index] = routes_q[index] != '0;
    end
  end

endmodule
