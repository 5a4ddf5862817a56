// ACL engine that places the rules of both ACL tables in 64 priority classes.
module sol_plo
  import sol_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 cmd_plo_req_valid,
    output logic                 plo_cmd_req_ready,
    input  engine_cmd_t          cmd_plo_req,
    output logic                 plo_cmd_done,
    output engine_result_t       plo_cmd_result,
    output logic                 plo_cmd_result_stamped,
    output logic                 plo_cmd_op_valid,
    input  logic                 cmd_plo_op_ready,
    output slot_op_t             plo_cmd_op,
    input  logic                 cmd_plo_resp_valid,
    input  slot_resp_t           cmd_plo_resp,
    input  bank_map_t            bankmap_plo_map,
    input  logic                 cmd_plo_renumber_valid,
    input  renumber_t            cmd_plo_renumber,
    output logic                 plo_cmd_renumber_busy,
    output route_pos_t     [1:0] plo_cmd_pool_first,      // A4, A6
    output route_pos_t     [1:0] plo_cmd_pool_end,        // A4, A6
    output logic           [1:0] plo_cmd_table_used       // A4, A6
);

  localparam int NUM_ACL_TABLES = 2;
  localparam int HALF_CLASSES = NUM_CLASSES / 2;
  localparam int NUM_BOUNDS = NUM_CLASSES + 2;  // top[0..32], then bottom[31..63]
  localparam int BOUND_IDX_W = $clog2(NUM_BOUNDS);
  localparam int POOL_START = HALF_CLASSES;  // top[32]
  localparam int POOL_END = HALF_CLASSES + 1;  // bottom[31]
  localparam int POSITION_W = $clog2(NUM_ROWS / 2 + 1);  // holds the A4 entry count
  localparam logic [31:0] REASON_OTHER_CLASS = 32'd14;

  typedef logic [POSITION_W-1:0] position_t;
  typedef position_t [NUM_BOUNDS-1:0] bounds_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [RULE_ID_W-1:0] rule_id_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_READ,
    ST_DECIDE,
    ST_SETUP,
    ST_CONVERT,
    ST_CHECK,
    ST_COMMIT,
    ST_MOVE,
    ST_FINAL,
    ST_SINGLE,
    ST_DRAIN,
    ST_FINISH
  } state_e;

  typedef enum logic [1:0] {
    KIND_INSERT,
    KIND_DELETE,
    KIND_REPLACE,
    KIND_QUERY
  } kind_e;

  // REQUEST
  state_e      state_q;
  state_e      state_next;
  logic        ready_q;
  logic        request_accept;
  engine_cmd_t request_q;
  logic        request_a6;

  assign plo_cmd_req_ready = ready_q && !plo_cmd_renumber_busy;
  assign request_accept = cmd_plo_req_valid && plo_cmd_req_ready;

  always_ff @(posedge clk) begin
    if (request_accept) begin
      request_q <= cmd_plo_req;
    end
  end

  assign request_a6 = request_q.table_id == TBL_A6;

  // DECISION STATE
  kind_e                       kind_q;
  status_e                     status_q;
  logic      [           31:0] detail_q;
  class_t                      class_q;
  position_t                   rule_position_q;
  logic                        class_upper;
  logic      [BOUND_IDX_W-1:0] class_first_bound;  // the bound that opens the class

  assign class_upper = !class_q[CLASS_W-1];
  assign class_first_bound = BOUND_IDX_W'(class_q) + BOUND_IDX_W'(!class_upper);

  // BOUNDS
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

  bounds_t [NUM_ACL_TABLES-1:0] table_bound;
  bounds_t                      bound_sel;
  logic                         bound_increment_q;
  logic                         bound_update;
  logic                         update_q;  // FINISH of a successful insert or delete

  assign bound_sel = table_bound[request_a6];
  assign bound_update = update_q;

  sol_plo_bounds #(
      .POSITION_W(POSITION_W)
  ) u_bounds (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .plo_bounds_renumber_valid(cmd_plo_renumber_valid),
      .plo_bounds_renumber      (cmd_plo_renumber),
      .plo_bounds_update        (bound_update),
      .plo_bounds_table_a6      (request_a6),
      .plo_bounds_class         (class_q),
      .plo_bounds_increment     (bound_increment_q),
      .bounds_plo_bound         (table_bound),
      .bounds_plo_pool_first    (plo_cmd_pool_first),
      .bounds_plo_pool_end      (plo_cmd_pool_end)
  );

  // LIVE RULE COUNTS
  position_t [NUM_ACL_TABLES-1:0] live_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_count_q <= '0;
    end else if (cmd_plo_renumber_valid) begin
      for (int index = 0; index < NUM_ACL_TABLES; index++) begin
        if (cmd_plo_renumber.drop[index]) begin
          live_count_q[index] <= '0;
        end
      end
    end else if (bound_update) begin
      live_count_q[request_a6] <= (kind_q == KIND_INSERT) ? live_count_q[request_a6] + 1'b1
                                                         : live_count_q[request_a6] - 1'b1;
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_ACL_TABLES; index++) begin
      plo_cmd_table_used[index] = live_count_q[index] != '0;
    end
  end

  // RULE MAP
  logic      request_read;
  logic      map_probe_en;
  rule_id_t  map_probe_id;
  logic      map_read_en;
  rule_id_t  map_read_id;
  logic      map_live;
  logic      map_table_a6;
  class_t    map_class;
  position_t map_position;
  logic      map_write_en;
  rule_id_t  map_write_id;
  logic      map_write_table_a6;
  class_t    map_write_class;
  position_t map_write_position;
  logic      moved_valid;  // a moved rule's new position
  rule_id_t  moved_id;
  class_t    moved_class;
  position_t moved_position;
  position_t commit_position_q;
  logic      finish_insert;
  logic      scan_probe_en;
  rule_id_t  scan_probe_id;
  logic      scan_read_en;
  rule_id_t  scan_id;
  logic      scan_write_en;
  logic      scan_write_table_a6;
  class_t    scan_write_class;
  position_t scan_write_position;
  logic      scan_kill;
  logic      map_live_en;
  rule_id_t  map_live_id;
  logic      map_live_value;

  // The scan owns the map while it runs, and the engine is idle then.
  assign request_read  = state_q == ST_READ;
  assign finish_insert = bound_update && kind_q == KIND_INSERT;
  assign map_probe_en  = request_read || scan_probe_en;
  assign map_probe_id  = plo_cmd_renumber_busy ? scan_probe_id : request_q.rule_id;
  assign map_read_en   = request_read || scan_read_en;
  assign map_read_id   = plo_cmd_renumber_busy ? scan_id : request_q.rule_id;

  assign map_live_en    = bound_update || scan_kill;
  assign map_live_id    = plo_cmd_renumber_busy ? scan_id : request_q.rule_id;
  assign map_live_value = !plo_cmd_renumber_busy && kind_q == KIND_INSERT;

  always_comb begin
    map_write_en = moved_valid || finish_insert || scan_write_en;
    if (plo_cmd_renumber_busy) begin
      map_write_id = scan_id;
      map_write_table_a6 = scan_write_table_a6;
      map_write_class = scan_write_class;
      map_write_position = scan_write_position;
    end else if (moved_valid) begin
      map_write_id = moved_id;
      map_write_table_a6 = request_a6;
      map_write_class = moved_class;
      map_write_position = moved_position;
    end else begin
      map_write_id = request_q.rule_id;
      map_write_table_a6 = request_a6;
      map_write_class = class_q;
      map_write_position = commit_position_q;
    end
  end

  sol_plo_map #(
      .POSITION_W(POSITION_W)
  ) u_map (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .plo_map_probe_en      (map_probe_en),
      .plo_map_probe_id      (map_probe_id),
      .map_plo_live          (map_live),
      .plo_map_read_en       (map_read_en),
      .plo_map_read_id       (map_read_id),
      .map_plo_table_a6      (map_table_a6),
      .map_plo_class         (map_class),
      .map_plo_position      (map_position),
      .plo_map_write_en      (map_write_en),
      .plo_map_write_id      (map_write_id),
      .plo_map_write_table_a6(map_write_table_a6),
      .plo_map_write_class   (map_write_class),
      .plo_map_write_position(map_write_position),
      .plo_map_live_en       (map_live_en),
      .plo_map_live_id       (map_live_id),
      .plo_map_live_value    (map_live_value)
  );

  // RENUMBER SCAN
  // Only tables that hold rules need the scan, for new positions or for a
  // drop, and the pool end before the move splits the stored positions.
  renumber_t                                      scan_renumber;
  logic      [NUM_ACL_TABLES-1:0][POSITION_W-1:0] scan_from;

  always_comb begin
    scan_renumber.en   = cmd_plo_renumber.en & plo_cmd_table_used;
    scan_renumber.grow = cmd_plo_renumber.grow;
    scan_renumber.drop = cmd_plo_renumber.drop & plo_cmd_table_used;
    for (int index = 0; index < NUM_ACL_TABLES; index++) begin
      scan_from[index] = table_bound[index][POOL_END];
    end
  end

  sol_plo_scan #(
      .POSITION_W(POSITION_W)
  ) u_scan (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .plo_scan_start         (cmd_plo_renumber_valid),
      .plo_scan_renumber      (scan_renumber),
      .plo_scan_from          (scan_from),
      .scan_plo_busy          (plo_cmd_renumber_busy),
      .scan_map_probe_en      (scan_probe_en),
      .scan_map_probe_id      (scan_probe_id),
      .map_scan_live          (map_live),
      .scan_map_read_en       (scan_read_en),
      .scan_map_id            (scan_id),
      .map_scan_table_a6      (map_table_a6),
      .map_scan_class         (map_class),
      .map_scan_position      (map_position),
      .scan_map_write_en      (scan_write_en),
      .scan_map_write_table_a6(scan_write_table_a6),
      .scan_map_write_class   (scan_write_class),
      .scan_map_write_position(scan_write_position),
      .scan_map_kill          (scan_kill)
  );

  // DECISION
  // A live id in its own table and class is replaced even in a full table,
  // so presence is decided before the pool is looked at.
  logic    same_table;
  logic    same_class;
  logic    pool_empty;
  kind_e   decide_kind;
  status_e decide_status;

  assign same_table = map_table_a6 == request_a6;
  assign same_class = map_class == request_q.acl_class;
  assign pool_empty = bound_sel[POOL_START] == bound_sel[POOL_END];

  always_comb begin
    decide_kind   = KIND_QUERY;
    decide_status = ST_OK;
    case (request_q.opcode)
      OP_ACL_INSERT: begin
        decide_kind = KIND_INSERT;
        if (map_live && same_table && same_class) begin
          decide_kind = KIND_REPLACE;
        end else if (map_live) begin
          decide_status = ST_MALFORMED;
        end else if (pool_empty) begin
          decide_status = ST_TABLE_FULL;
        end
      end
      OP_ACL_DELETE: begin
        decide_kind = KIND_DELETE;
        if (!(map_live && same_table)) begin
          decide_status = ST_KEY_MISSING;
        end
      end
      default: begin
        if (!(map_live && same_table)) begin
          decide_status = ST_KEY_MISSING;
        end
      end
    endcase
  end

  // SETUP
  position_t class_start;
  position_t class_end;
  position_t first_dst_position_q;  // destination of the first move

  assign class_start = bound_at(bound_sel, class_first_bound);
  assign class_end   = bound_at(bound_sel, class_first_bound + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q  <= KIND_QUERY;
      class_q <= '0;
    end else if (state_q == ST_DECIDE) begin
      kind_q  <= decide_kind;
      class_q <= (request_q.opcode == OP_ACL_INSERT) ? request_q.acl_class : map_class;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_DECIDE) begin
      rule_position_q <= map_position;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_SETUP) begin
      if (kind_q == KIND_INSERT) begin
        first_dst_position_q <= class_upper ? bound_sel[POOL_START] : bound_sel[POOL_END] - 1'b1;
        commit_position_q <= class_upper ? class_end : class_start - 1'b1;
      end else begin
        first_dst_position_q <= rule_position_q;
        commit_position_q <= rule_position_q;
      end
    end
  end

  // CLASS WALK
  logic      walk_kill;
  logic      walk_finished;
  logic      walk_valid;
  class_t    walk_class;
  position_t walk_position;

  assign walk_kill = state_q == ST_FINISH;

  sol_plo_walk #(
      .POSITION_W(POSITION_W)
  ) u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .plo_walk_start        (state_q == ST_SETUP),
      .plo_walk_kill         (walk_kill),
      .plo_walk_insert       (kind_q == KIND_INSERT),
      .plo_walk_delete       (kind_q == KIND_DELETE),
      .plo_walk_class        (class_q),
      .plo_walk_rule_position(rule_position_q),
      .plo_walk_bound        (bound_sel),
      .walk_plo_finished     (walk_finished),
      .walk_plo_valid        (walk_valid),
      .walk_plo_class        (walk_class),
      .walk_plo_position     (walk_position)
  );

  // Direction of the bound updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_increment_q <= 1'b0;
    end else if (state_q == ST_SETUP) begin
      bound_increment_q <= (kind_q == KIND_INSERT) == class_upper;
    end
  end

  // SLOT OPERATIONS
  logic                   ops_issue;
  logic                   ops_drained;
  logic                   ops_checks_clean;
  logic                   ops_check_failed;
  logic                   ops_failed;
  slot_t                  ops_err_slot;
  logic                   ops_moves_listed;
  logic                   ops_last_move;
  logic  [MOVE_CNT_W-1:0] ops_moves;
  logic                   ops_commit_skipped;  // also the commit answer arriving now
  logic                   ops_any;
  logic                   ops_hit;
  seq_t                   ops_commit_seq;

  sol_plo_ops #(
      .POSITION_W(POSITION_W)
  ) u_ops (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .plo_ops_read              (state_q == ST_READ),
      .plo_ops_setup             (state_q == ST_SETUP),
      .plo_ops_convert           (state_q == ST_CONVERT),
      .plo_ops_check             (state_q == ST_CHECK),
      .plo_ops_commit            (state_q == ST_COMMIT),
      .plo_ops_move              (state_q == ST_MOVE),
      .plo_ops_final             (state_q == ST_FINAL),
      .plo_ops_single            (state_q == ST_SINGLE),
      .plo_ops_finish            (walk_kill),
      .plo_ops_insert            (kind_q == KIND_INSERT),
      .plo_ops_replace           (kind_q == KIND_REPLACE),
      .plo_ops_query             (kind_q == KIND_QUERY),
      .plo_ops_request           (request_q),
      .plo_ops_first_dst_position(first_dst_position_q),
      .plo_ops_commit_position   (commit_position_q),
      .bankmap_plo_map           (bankmap_plo_map),
      .walk_ops_finished         (walk_finished),
      .walk_ops_valid            (walk_valid),
      .walk_ops_class            (walk_class),
      .walk_ops_position         (walk_position),
      .ops_plo_issue             (ops_issue),
      .ops_plo_drained           (ops_drained),
      .ops_plo_checks_clean      (ops_checks_clean),
      .ops_plo_check_failed      (ops_check_failed),
      .ops_plo_failed            (ops_failed),
      .ops_plo_err_slot          (ops_err_slot),
      .ops_plo_moves_listed      (ops_moves_listed),
      .ops_plo_last_move         (ops_last_move),
      .ops_plo_moves             (ops_moves),
      .ops_plo_commit_skipped    (ops_commit_skipped),
      .ops_plo_any               (ops_any),
      .ops_plo_hit               (ops_hit),
      .ops_plo_commit_seq        (ops_commit_seq),
      .ops_plo_update_valid      (moved_valid),
      .ops_plo_update_id         (moved_id),
      .ops_plo_update_class      (moved_class),
      .ops_plo_update_position   (moved_position),
      .plo_cmd_op_valid          (plo_cmd_op_valid),
      .cmd_plo_op_ready          (cmd_plo_op_ready),
      .plo_cmd_op                (plo_cmd_op),
      .cmd_plo_resp_valid        (cmd_plo_resp_valid),
      .cmd_plo_resp              (cmd_plo_resp)
  );

  // Command status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= ST_OK;
      detail_q <= '0;
    end else if (state_q == ST_DECIDE) begin
      status_q <= decide_status;
      detail_q <= (decide_status == ST_MALFORMED) ? REASON_OTHER_CLASS : '0;
    end else if (ops_check_failed) begin
      status_q <= ST_SHADOW_ERROR;
      detail_q <= {16'd0, 8'(ops_err_slot.bank), 8'(ops_err_slot.row)};
    end
  end

  // STATE
  // A failed CHECK ends the command once every operation in flight is
  // answered.
  always_comb begin
    state_next = state_q;
    case (state_q)
      ST_IDLE: if (request_accept) state_next = ST_READ;
      ST_READ: state_next = ST_DECIDE;
      ST_DECIDE: state_next = (decide_status == ST_OK) ? ST_SETUP : ST_FINISH;
      ST_SETUP: state_next = ST_CONVERT;
      ST_CONVERT: begin
        state_next = (kind_q == KIND_INSERT || kind_q == KIND_DELETE) ? ST_CHECK : ST_SINGLE;
      end
      ST_CHECK: begin
        if (ops_failed || ops_check_failed) begin
          state_next = ST_DRAIN;
        end else if (ops_checks_clean) begin
          if (kind_q == KIND_DELETE) begin
            state_next = ST_COMMIT;
          end else begin
            state_next = ops_moves_listed ? ST_MOVE : ST_FINAL;
          end
        end
      end
      ST_COMMIT: if (ops_issue) state_next = (ops_moves != '0) ? ST_MOVE : ST_DRAIN;
      ST_MOVE: if (ops_issue && ops_last_move) state_next = ST_FINAL;
      ST_FINAL, ST_SINGLE: if (ops_issue) state_next = ST_DRAIN;
      ST_DRAIN: if (ops_drained) state_next = ST_FINISH;
      default: state_next = ST_IDLE;
    endcase
  end

  // The table updates fan out to every bound, so their strobe is a flop of
  // its own rather than a decode of the state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      ready_q  <= 1'b0;
      update_q <= 1'b0;
    end else begin
      state_q <= state_next;
      ready_q <= state_next == ST_IDLE;
      update_q <= state_q == ST_DRAIN && ops_drained && !ops_failed && !ops_commit_skipped
          && (kind_q == KIND_INSERT || kind_q == KIND_DELETE);
    end
  end

  // RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plo_cmd_done <= 1'b0;
      plo_cmd_result <= '0;
      plo_cmd_result_stamped <= 1'b0;
    end else begin
      plo_cmd_done <= state_q == ST_FINISH;
      if (state_q == ST_FINISH) begin
        plo_cmd_result.status <= status_q;
        plo_cmd_result.detail <= detail_q;
        plo_cmd_result.commit_seq <= ops_any ? ops_commit_seq : '0;
        plo_cmd_result.moves <= (status_q == ST_OK) ? ops_moves : '0;
        plo_cmd_result.hit <= status_q == ST_OK && ops_hit;
        plo_cmd_result_stamped <= ops_any;
      end
    end
  end

endmodule
