// Class bounds of both ACL tables, moved by inserts, deletes, bank moves and drops.
module sol_plo_bounds
  import sol_pkg::*;
#(
    parameter  int POSITION_W = 12,
    localparam int NUM_BOUNDS = NUM_CLASSES + 2
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     plo_bounds_renumber_valid,
    input  renumber_t                                                plo_bounds_renumber,
    input  logic                                                     plo_bounds_update,
    input  logic                                                     plo_bounds_table_a6,
    input  logic       [CLASS_W-1:0]                                 plo_bounds_class,
    input  logic                                                     plo_bounds_increment,
    output logic       [        1:0][NUM_BOUNDS-1:0][POSITION_W-1:0] bounds_plo_bound,
    output route_pos_t [        1:0]                                 bounds_plo_pool_first,
    output route_pos_t [        1:0]                                 bounds_plo_pool_end
);

  localparam int NUM_ACL_TABLES = 2;
  localparam int POOL_START = NUM_CLASSES / 2;  // top[32]
  localparam int POOL_END = POOL_START + 1;  // bottom[31]

  typedef logic [POSITION_W-1:0] position_t;
  typedef position_t [NUM_BOUNDS-1:0] bounds_t;

  function automatic position_t bank_entries(logic table_a6);
    return position_t'(BANK_ROWS >> table_width_log2(table_a6 ? TBL_A6 : TBL_A4));
  endfunction

  bounds_t   [NUM_ACL_TABLES-1:0] bound_q;
  bounds_t                        bound_sel;
  bounds_t                        bound_plus;
  bounds_t                        bound_minus;
  logic      [    NUM_BOUNDS-1:0] bound_in_range;
  logic                           class_upper;
  logic      [NUM_ACL_TABLES-1:0] renumber_table;
  logic      [NUM_ACL_TABLES-1:0] drop_table;  // back to a table with no banks
  position_t [NUM_ACL_TABLES-1:0] renumber_step;

  assign bound_sel   = bound_q[plo_bounds_table_a6];
  assign class_upper = !plo_bounds_class[CLASS_W-1];

  // INSERT AND DELETE
  always_comb begin
    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      bound_plus[bound]  = bound_sel[bound] + 1'b1;
      bound_minus[bound] = bound_sel[bound] - 1'b1;
    end
  end

  // Bounds between the class and the pool
  always_comb begin
    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      if (class_upper) begin
        bound_in_range[bound] = bound > int'(plo_bounds_class) && bound <= POOL_START;
      end else begin
        bound_in_range[bound] = bound >= POOL_END && bound <= int'(plo_bounds_class) + 1;
      end
    end
  end

  // BANK MOVES
  // Plus or minus one bank of entries, as a two's complement step
  assign renumber_table = plo_bounds_renumber_valid ? plo_bounds_renumber.en : '0;
  assign drop_table = plo_bounds_renumber_valid ? plo_bounds_renumber.drop : '0;

  always_comb begin
    for (int index = 0; index < NUM_ACL_TABLES; index++) begin
      renumber_step[index] = plo_bounds_renumber.grow[index] ? bank_entries(1'(index)) :
          -bank_entries(1'(index));
    end
  end

  // BOUND REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= '0;
    end else begin
      for (int index = 0; index < NUM_ACL_TABLES; index++) begin
        for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
          if (drop_table[index]) begin
            bound_q[index][bound] <= '0;
          end else if (renumber_table[index] && bound >= POOL_END) begin
            bound_q[index][bound] <= bound_q[index][bound] + renumber_step[index];
          end else if (plo_bounds_update && plo_bounds_table_a6 == 1'(index)
              && bound_in_range[bound]) begin
            bound_q[index][bound] <= plo_bounds_increment ? bound_plus[bound] : bound_minus[bound];
          end
        end
      end
    end
  end

  assign bounds_plo_bound = bound_q;

  always_comb begin
    for (int index = 0; index < NUM_ACL_TABLES; index++) begin
      bounds_plo_pool_first[index] = route_pos_t'(bound_q[index][POOL_START]);
      bounds_plo_pool_end[index]   = route_pos_t'(bound_q[index][POOL_END]);
    end
  end

endmodule
