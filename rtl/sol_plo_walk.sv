// Class walk of the ACL engine that lists the pool-side entry of each class on a ripple.
module sol_plo_walk
  import sol_pkg::*;
#(
    parameter  int POSITION_W = 12,
    localparam int NUM_BOUNDS = NUM_CLASSES + 2
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  plo_walk_start,
    input  logic                                  plo_walk_kill,
    input  logic                                  plo_walk_insert,
    input  logic                                  plo_walk_delete,
    input  logic [   CLASS_W-1:0]                 plo_walk_class,
    input  logic [POSITION_W-1:0]                 plo_walk_rule_position,
    input  logic [NUM_BOUNDS-1:0][POSITION_W-1:0] plo_walk_bound,
    output logic                                  walk_plo_finished,
    output logic                                  walk_plo_valid,
    output logic [   CLASS_W-1:0]                 walk_plo_class,
    output logic [POSITION_W-1:0]                 walk_plo_position
);

  localparam int HALF_CLASSES = NUM_CLASSES / 2;
  localparam int BOUND_IDX_W = $clog2(NUM_BOUNDS);

  typedef logic [POSITION_W-1:0] position_t;
  typedef position_t [NUM_BOUNDS-1:0] bounds_t;
  typedef logic [CLASS_W-1:0] class_t;

  localparam class_t LAST_UPPER_CLASS = class_t'(HALF_CLASSES - 1);
  localparam class_t FIRST_LOWER_CLASS = class_t'(HALF_CLASSES);

  // A bound index can name more bounds than there are. The bound is picked
  // by compare, so an index past the last bound reads zero.
  function automatic position_t bound_at(bounds_t bounds, logic [BOUND_IDX_W-1:0] index);
    bound_at = '0;
    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      if (index == BOUND_IDX_W'(bound)) begin
        bound_at = bounds[bound];
      end
    end
  endfunction

  // CLASS WALK
  // One class per cycle toward the pool. A delete starts at its own class
  // and an insert at the next one.
  logic                        class_upper;
  logic                        walk_active_q;
  logic                        walk_down_q;
  class_t                      walk_class_q;
  class_t                      walk_stop_q;
  logic      [BOUND_IDX_W-1:0] walk_first_bound;
  logic                        walk1_valid_q;
  class_t                      walk1_class_q;
  position_t                   walk1_start_q;
  position_t                   walk1_end_q;
  position_t                   walk1_source;
  logic                        walk1_keep;
  logic                        walk2_valid_q;
  class_t                      walk2_class_q;
  position_t                   walk2_position_q;

  assign class_upper = !plo_walk_class[CLASS_W-1];
  assign walk_plo_finished = !walk_active_q && !walk1_valid_q && !walk2_valid_q;
  assign walk_first_bound = BOUND_IDX_W'(walk_class_q) + BOUND_IDX_W'(walk_class_q[CLASS_W-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
    end else if (plo_walk_start) begin
      if (plo_walk_insert) begin
        walk_active_q <= plo_walk_class != LAST_UPPER_CLASS && plo_walk_class != FIRST_LOWER_CLASS;
      end else begin
        walk_active_q <= plo_walk_delete;
      end
    end else if (plo_walk_kill || (walk_active_q && walk_class_q == walk_stop_q)) begin
      walk_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_down_q  <= 1'b0;
      walk_class_q <= '0;
      walk_stop_q  <= '0;
    end else if (plo_walk_start) begin
      walk_down_q <= plo_walk_insert == class_upper;
      if (plo_walk_insert) begin
        walk_class_q <= class_upper ? LAST_UPPER_CLASS : FIRST_LOWER_CLASS;
        walk_stop_q  <= class_upper ? plo_walk_class + 1'b1 : plo_walk_class - 1'b1;
      end else begin
        walk_class_q <= plo_walk_class;
        walk_stop_q  <= class_upper ? LAST_UPPER_CLASS : FIRST_LOWER_CLASS;
      end
    end else if (walk_active_q) begin
      walk_class_q <= walk_down_q ? walk_class_q - 1'b1 : walk_class_q + 1'b1;
    end
  end

  // Class bounds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk1_valid_q <= 1'b0;
    end else begin
      walk1_valid_q <= walk_active_q && !plo_walk_kill;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_active_q) begin
      walk1_class_q <= walk_class_q;
      walk1_start_q <= bound_at(plo_walk_bound, walk_first_bound);
      walk1_end_q   <= bound_at(plo_walk_bound, walk_first_bound + 1'b1);
    end
  end

  // Source of the class
  // The deleted rule needs no move when it already is the pool-side entry.
  assign walk1_source = walk_down_q ? walk1_start_q : walk1_end_q - 1'b1;
  assign walk1_keep = walk1_start_q != walk1_end_q && !(plo_walk_delete
      && walk1_class_q == plo_walk_class && walk1_source == plo_walk_rule_position);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk2_valid_q <= 1'b0;
    end else begin
      walk2_valid_q <= walk1_valid_q && walk1_keep && !plo_walk_kill;
    end
  end

  always_ff @(posedge clk) begin
    if (walk1_valid_q) begin
      walk2_class_q <= walk1_class_q;
      walk2_position_q <= walk1_source;
    end
  end

  assign walk_plo_valid = walk2_valid_q;
  assign walk_plo_class = walk2_class_q;
  assign walk_plo_position = walk2_position_q;

endmodule
