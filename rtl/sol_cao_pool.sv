// Pool bounds and route counts of the two route tables.
module sol_cao_pool
  import sol_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  bank_map_t        bankmap_pool_map,
    input  logic       [1:0] cao_pool_table_reset,  // R4, R6
    input  logic             cao_pool_table_r6,
    input  logic             cao_pool_update,
    input  logic             cao_pool_hop,          // the restore hop moves the hole
    input  logic             cao_pool_insert,
    input  logic             cao_pool_hole_above,
    input  logic             cao_pool_side_above,
    output route_pos_t       pool_cao_first,
    output route_pos_t       pool_cao_end,
    output logic       [1:0] pool_cao_table_used    // R4, R6
);

  localparam int BANK_COUNT_W = $clog2(NUM_BANKS + 1);
  localparam int ROUTE_COUNT_W = ROUTE_POS_W;

  function automatic table_e route_table(logic table_r6);
    return table_r6 ? TBL_R6 : TBL_R4;
  endfunction

  logic request_r6;
  logic pool_update;
  logic hop_q;
  logic hole_above_q;
  logic side_above_q;

  assign request_r6 = cao_pool_table_r6;
  assign pool_update = cao_pool_update;
  assign hop_q = cao_pool_hop;
  assign hole_above_q = cao_pool_hole_above;
  assign side_above_q = cao_pool_side_above;

  // TABLE SIZES
  logic       [1:0][BANK_COUNT_W-1:0] bank_count;
  route_pos_t [1:0]                   entry_count;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      table_e table_id;
      table_id = route_table(1'(index));
      bank_count[index] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bankmap_pool_map[bank].assigned && bankmap_pool_map[bank].table_id == table_id) begin
          bank_count[index] = bank_count[index] + 1'b1;
        end
      end
      entry_count[index] = route_pos_t'(bank_count[index]) <<
          (ROW_IDX_W - int'(table_width_log2(table_id)));
    end
  end


  // POOL
  route_pos_t [1:0] pool_first_q;
  route_pos_t [1:0] pool_end_q;
  logic             pool_first_up;
  logic             pool_first_down;
  logic             pool_end_up;
  logic             pool_end_down;

  assign pool_cao_first = pool_first_q[request_r6];
  assign pool_cao_end   = pool_end_q[request_r6];

  // Above: the hole or the route goes to or leaves the upper side.
  always_comb begin
    pool_first_up = 1'b0;
    pool_first_down = 1'b0;
    pool_end_up = 1'b0;
    pool_end_down = 1'b0;
    if (hop_q) begin
      pool_first_down = hole_above_q;
      pool_end_down = hole_above_q;
      pool_first_up = !hole_above_q;
      pool_end_up = !hole_above_q;
    end else if (cao_pool_insert) begin
      pool_first_up = side_above_q;
      pool_end_down = !side_above_q;
    end else begin
      pool_first_down = hole_above_q;
      pool_end_up = !hole_above_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_first_q <= '0;
      pool_end_q   <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (cao_pool_table_reset[index]) begin
          pool_first_q[index] <= '0;
          pool_end_q[index]   <= entry_count[index];
        end else if (pool_update && request_r6 == 1'(index)) begin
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
        if (cao_pool_table_reset[index]) begin
          routes_q[index] <= '0;
        end else if (pool_update && !hop_q && request_r6 == 1'(index)) begin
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
