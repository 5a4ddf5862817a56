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
    // The moved bit of an answer only counts moves in sol_cmd.
    // verilator lint_off UNUSEDSIGNAL
    input  slot_resp_t           cmd_plo_resp,
    // verilator lint_on UNUSEDSIGNAL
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
  localparam int FLAT_W = BANK_W + ROW_IDX_W;
  localparam int MAX_MOVES = HALF_CLASSES;
  localparam int LIST_IDX_W = $clog2(MAX_MOVES);
  localparam int LIST_COUNT_W = LIST_IDX_W + 1;
  localparam logic [31:0] REASON_OTHER_CLASS = 32'd14;
  localparam int MAX_IN_FLIGHT = 8;  // operations issued and not yet answered
  localparam int IN_FLIGHT_W = $clog2(MAX_IN_FLIGHT + 1);

  typedef logic [POSITION_W-1:0] position_t;
  typedef position_t [NUM_BOUNDS-1:0] bounds_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [RULE_ID_W-1:0] rule_id_t;
  typedef logic [LIST_COUNT_W-1:0] list_count_t;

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

  // Fields that change per operation
  typedef struct packed {
    slot_op_e             op;
    slot_t                dst;
    slot_t                src;
    logic [MAX_GROUP-1:0] valid;
    logic                 hit_clear;
    logic                 retire_moved;
    slot_t                moved_to;
  } op_control_t;

  function automatic table_e acl_table(logic table_a6);
    return table_a6 ? TBL_A6 : TBL_A4;
  endfunction

  // Rank and row are fields of the position shifted by the entry width,
  // because E * w is the bank size.
  function automatic slot_t position_slot(position_t position, logic table_a6, bank_map_t map);
    table_e table_id;
    logic [FLAT_W-1:0] flat;
    bank_idx_t rank;
    slot_t slot;
    table_id = acl_table(table_a6);
    flat = FLAT_W'(position) << table_width_log2(table_id);
    rank = bank_idx_t'(flat >> ROW_IDX_W);
    slot.row = flat[ROW_IDX_W-1:0];
    slot.bank = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (map[bank].assigned && map[bank].table_id == table_id && map[bank].rank == rank) begin
        slot.bank = slot.bank | bank_idx_t'(bank);
      end
    end
    return slot;
  endfunction

  // REQUEST
  state_e            state_q;
  state_e            state_next;
  logic              ready_q;
  logic              request_accept;
  // The route fields of the engine command stay unread here.
  // verilator lint_off UNUSEDSIGNAL
  engine_cmd_t       request_q;
  // verilator lint_on UNUSEDSIGNAL
  logic              request_a6;
  logic        [1:0] request_width_log2;

  assign plo_cmd_req_ready = ready_q && !plo_cmd_renumber_busy;
  assign request_accept = cmd_plo_req_valid && plo_cmd_req_ready;

  always_ff @(posedge clk) begin
    if (request_accept) begin
      request_q <= cmd_plo_req;
    end
  end

  assign request_a6 = request_q.table_id == TBL_A6;
  assign request_width_log2 = table_width_log2(request_q.table_id);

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

  bounds_t [NUM_ACL_TABLES-1:0] bound_q;
  bounds_t                      bound_sel;
  logic                         bound_increment_q;
  logic                         bound_update;
  logic                         update_q;  // FINISH of a successful insert or delete
  logic                         commit_skipped_q;
  logic                         commit_skipped;  // also the commit answer arriving now

  assign bound_sel = bound_q[request_a6];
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
      .bounds_plo_bound         (bound_q),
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
  logic      update_valid_q;  // a moved rule's new position
  rule_id_t  update_id_q;
  class_t    update_class_q;
  position_t update_position_q;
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
    map_write_en = update_valid_q || finish_insert || scan_write_en;
    if (plo_cmd_renumber_busy) begin
      map_write_id = scan_id;
      map_write_table_a6 = scan_write_table_a6;
      map_write_class = scan_write_class;
      map_write_position = scan_write_position;
    end else if (update_valid_q) begin
      map_write_id = update_id_q;
      map_write_table_a6 = request_a6;
      map_write_class = update_class_q;
      map_write_position = update_position_q;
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
      scan_from[index] = bound_q[index][POOL_END];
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
  logic      walk2_valid_q;
  class_t    walk2_class_q;
  position_t walk2_position_q;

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
      .walk_plo_valid        (walk2_valid_q),
      .walk_plo_class        (walk2_class_q),
      .walk_plo_position     (walk2_position_q)
  );

  // Direction of the bound updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_increment_q <= 1'b0;
    end else if (state_q == ST_SETUP) begin
      bound_increment_q <= (kind_q == KIND_INSERT) == class_upper;
    end
  end

  // MOVE LIST
  list_count_t                 list_count_q;
  position_t   [MAX_MOVES-1:0] list_position_q;
  slot_t       [MAX_MOVES-1:0] list_slot_q;
  class_t      [MAX_MOVES-1:0] list_class_q;
  rule_id_t    [MAX_MOVES-1:0] list_owner_q;  // from the CHECK answers
  logic                        list_append;

  assign list_append = walk2_valid_q && !walk_kill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_count_q <= '0;
    end else if (state_q == ST_SETUP) begin
      list_count_q <= '0;
    end else if (list_append) begin
      list_count_q <= list_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (list_append) begin
      list_position_q[LIST_IDX_W'(list_count_q)] <= walk2_position_q;
      list_slot_q[LIST_IDX_W'(list_count_q)] <= position_slot(
          walk2_position_q, request_a6, bankmap_plo_map
      );
      list_class_q[LIST_IDX_W'(list_count_q)] <= walk2_class_q;
    end
  end

  // FIXED SLOTS
  slot_t first_dst_slot_q;
  slot_t commit_slot_q;

  always_ff @(posedge clk) begin
    if (state_q == ST_CONVERT) begin
      first_dst_slot_q <= position_slot(first_dst_position_q, request_a6, bankmap_plo_map);
      commit_slot_q <= position_slot(commit_position_q, request_a6, bankmap_plo_map);
    end
  end

  // OPERATION ISSUE
  // Operations go out back to back, each as soon as the writer takes the one
  // before. A tag per operation in flight says what its answer carries, and
  // the writer answers in issue order.
  typedef struct packed {
    logic check;
    logic commit;
  } op_tag_t;

  logic                          op_valid_q;
  op_control_t                   op_q;
  op_control_t                   issue_op;
  op_tag_t                       issue_tag;
  op_tag_t                       resp_tag;
  logic                          issue;
  logic                          op_accept;
  logic                          op_free;
  logic                          tag_room;
  logic                          tag_valid;
  logic        [IN_FLIGHT_W-1:0] in_flight;
  logic                          resp_fire;
  logic                          drained;
  logic                          check_failed;
  logic                          failed_q;
  logic                          checks_clean;
  logic                          checks_left;
  list_count_t                   list_index_q;
  list_count_t                   check_answer_q;
  list_count_t                   move_total_q;
  logic                          move_first;
  slot_t                         list_source_slot;
  slot_t                         last_source_slot_q;
  slot_t                         last_dest_slot_q;
  position_t                     last_source_position_q;
  logic                          any_op_q;
  seq_t                          commit_seq_q;
  logic                          hit_q;
  logic        [  MAX_GROUP-1:0] write_valid;

  assign op_accept = op_valid_q && cmd_plo_op_ready;
  assign op_free = !op_valid_q || op_accept;
  assign resp_fire = cmd_plo_resp_valid && tag_valid;
  assign drained = in_flight == '0 || (in_flight == IN_FLIGHT_W'(1) && resp_fire);
  // Only a failed CHECK changes the flow. A MOVE that finds its source
  // uncorrectable and the SKIPPED answers behind it run on as if clean,
  // because sol_cmd fails that command and freezes the table.
  assign check_failed = resp_fire && resp_tag.check && cmd_plo_resp.status == SOP_SHADOW_ERR
      && !failed_q;
  assign checks_clean = walk_finished && list_index_q == list_count_q && drained && !failed_q
      && !check_failed;
  assign checks_left = list_index_q < list_count_q;
  assign move_first = list_index_q == '0;
  assign list_source_slot = list_slot_q[LIST_IDX_W'(list_index_q)];

  always_comb begin
    case (request_width_log2)
      2'd1:    write_valid = 4'b0011;
      2'd2:    write_valid = 4'b1111;
      default: write_valid = 4'b0001;
    endcase
  end

  always_comb begin
    issue_op = '0;
    case (state_q)
      ST_CHECK: begin
        issue_op.op  = SOP_CHECK;
        issue_op.src = list_source_slot;
        issue_op.dst = list_source_slot;
      end
      ST_MOVE: begin
        issue_op.op = SOP_MOVE;
        issue_op.src = list_source_slot;
        issue_op.dst = move_first ? first_dst_slot_q : last_source_slot_q;
        issue_op.retire_moved = !move_first;
        issue_op.moved_to = move_first ? '0 : last_dest_slot_q;
      end
      ST_COMMIT: begin
        issue_op.op  = SOP_INVALIDATE;
        issue_op.dst = commit_slot_q;
      end
      ST_FINAL: begin
        if (kind_q == KIND_INSERT) begin
          issue_op.op = SOP_WRITE;
          issue_op.dst = commit_slot_q;
          issue_op.valid = write_valid;
          issue_op.retire_moved = move_total_q != '0;
          issue_op.moved_to = (move_total_q != '0) ? last_dest_slot_q : '0;
        end else begin
          issue_op.op = SOP_INVALIDATE;
          issue_op.dst = last_source_slot_q;
          issue_op.retire_moved = 1'b1;
          issue_op.moved_to = last_dest_slot_q;
        end
      end
      ST_SINGLE: begin
        issue_op.dst = commit_slot_q;
        if (kind_q == KIND_REPLACE) begin
          issue_op.op = SOP_WRITE;
          issue_op.valid = write_valid;
        end else begin
          issue_op.op = SOP_HIT_QUERY;
          issue_op.hit_clear = request_q.hit_clear;
        end
      end
      default: ;
    endcase
  end

  assign issue_tag.check = state_q == ST_CHECK;
  assign issue_tag.commit = state_q == ST_COMMIT || state_q == ST_SINGLE
      || (state_q == ST_FINAL && kind_q == KIND_INSERT);

  // No CHECK goes out after one has failed, and the ones in flight drain.
  always_comb begin
    case (state_q)
      ST_CHECK: issue = op_free && tag_room && !failed_q && !check_failed && checks_left;
      ST_COMMIT, ST_MOVE, ST_FINAL, ST_SINGLE: issue = op_free && tag_room;
      default: issue = 1'b0;
    endcase
  end

  sol_fifo #(
      .DEPTH(MAX_IN_FLIGHT),
      .WIDTH($bits(op_tag_t))
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (tag_room),
      .in_data  (issue_tag),
      .out_valid(tag_valid),
      .out_ready(resp_fire),
      .out_data (resp_tag),
      .count    (in_flight)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else if (issue) begin
      op_valid_q <= 1'b1;
    end else if (op_accept) begin
      op_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= '0;
    end else if (issue) begin
      op_q <= issue_op;
    end
  end

  always_comb begin
    plo_cmd_op = '0;
    plo_cmd_op.op = op_q.op;
    plo_cmd_op.dst = op_q.dst;
    plo_cmd_op.src = op_q.src;
    plo_cmd_op.width_log2 = request_width_log2;
    plo_cmd_op.valid = op_q.valid;
    plo_cmd_op.x = request_q.x;
    plo_cmd_op.y = request_q.y;
    plo_cmd_op.ad = request_q.ad;
    plo_cmd_op.owner = OWNER_W'(request_q.rule_id);
    plo_cmd_op.hit_clear = op_q.hit_clear;
    plo_cmd_op.retire_moved = op_q.retire_moved;
    plo_cmd_op.moved_to = op_q.moved_to;
  end

  assign plo_cmd_op_valid = op_valid_q;

  // Checks, then moves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_index_q <= '0;
      move_total_q <= '0;
    end else if (state_q == ST_SETUP || (state_q == ST_CHECK && checks_clean)) begin
      list_index_q <= '0;
      move_total_q <= (state_q == ST_SETUP) ? '0 : list_count_q;
    end else if (issue && (state_q == ST_CHECK || state_q == ST_MOVE)) begin
      list_index_q <= list_index_q + 1'b1;
    end
  end

  // A move overwrites the source of the move before it, and the last
  // source is retired by the commit WRITE or the final INVALIDATE. The map
  // takes a moved rule's place when its move goes out.
  always_ff @(posedge clk) begin
    if (issue && state_q == ST_MOVE) begin
      last_source_slot_q <= issue_op.src;
      last_dest_slot_q <= issue_op.dst;
      last_source_position_q <= list_position_q[LIST_IDX_W'(list_index_q)];
      update_id_q <= list_owner_q[LIST_IDX_W'(list_index_q)];
      update_class_q <= list_class_q[LIST_IDX_W'(list_index_q)];
      update_position_q <= move_first ? first_dst_position_q : last_source_position_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= issue && state_q == ST_MOVE;
    end
  end

  // RESPONSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_answer_q <= '0;
      failed_q <= 1'b0;
    end else if (state_q == ST_SETUP) begin
      check_answer_q <= '0;
      failed_q <= 1'b0;
    end else begin
      if (resp_fire && resp_tag.check) begin
        check_answer_q <= check_answer_q + 1'b1;
      end
      if (check_failed) begin
        failed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resp_fire && resp_tag.check) begin
      list_owner_q[LIST_IDX_W'(check_answer_q)] <= RULE_ID_W'(cmd_plo_resp.owner);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_op_q <= 1'b0;
    end else if (state_q == ST_READ) begin
      any_op_q <= 1'b0;
    end else if (issue) begin
      any_op_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= 1'b0;
    end else if (state_q == ST_SETUP) begin
      hit_q <= 1'b0;
    end else if (resp_fire && resp_tag.commit) begin
      hit_q <= cmd_plo_resp.hit && kind_q == KIND_QUERY;
    end
  end

  always_ff @(posedge clk) begin
    if ((resp_fire && resp_tag.commit) || check_failed) begin
      commit_seq_q <= cmd_plo_resp.stamp;
    end
  end

  // An insert whose commit was squashed behind a failed move leaves the rule
  // map alone, because the rule id is shared with the other ACL table.
  assign commit_skipped = commit_skipped_q
      || (resp_fire && resp_tag.commit && cmd_plo_resp.status == SOP_SKIPPED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_skipped_q <= 1'b0;
    end else if (state_q == ST_SETUP) begin
      commit_skipped_q <= 1'b0;
    end else if (resp_fire && resp_tag.commit && cmd_plo_resp.status == SOP_SKIPPED) begin
      commit_skipped_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= ST_OK;
      detail_q <= '0;
    end else if (state_q == ST_DECIDE) begin
      status_q <= decide_status;
      detail_q <= (decide_status == ST_MALFORMED) ? REASON_OTHER_CLASS : '0;
    end else if (check_failed) begin
      status_q <= ST_SHADOW_ERROR;
      detail_q <= {16'd0, 8'(cmd_plo_resp.err_slot.bank), 8'(cmd_plo_resp.err_slot.row)};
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
        if (failed_q || check_failed) begin
          state_next = ST_DRAIN;
        end else if (checks_clean) begin
          if (kind_q == KIND_DELETE) begin
            state_next = ST_COMMIT;
          end else begin
            state_next = (list_count_q != '0) ? ST_MOVE : ST_FINAL;
          end
        end
      end
      ST_COMMIT: if (issue) state_next = (move_total_q != '0) ? ST_MOVE : ST_DRAIN;
      ST_MOVE: if (issue && list_index_q == move_total_q - 1'b1) state_next = ST_FINAL;
      ST_FINAL, ST_SINGLE: if (issue) state_next = ST_DRAIN;
      ST_DRAIN: if (drained) state_next = ST_FINISH;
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
      update_q <= state_q == ST_DRAIN && drained && !failed_q && !commit_skipped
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
        plo_cmd_result.commit_seq <= any_op_q ? commit_seq_q : '0;
        plo_cmd_result.moves <= (status_q == ST_OK) ? MOVE_CNT_W'(move_total_q) : '0;
        plo_cmd_result.hit <= status_q == ST_OK && hit_q;
        plo_cmd_result_stamped <= any_op_q;
      end
    end
  end

endmodule
