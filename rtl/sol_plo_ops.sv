// Move list, slot operation issue and answers in flight of the ACL engine.
module sol_plo_ops
  import sol_pkg::*;
#(
    parameter int POSITION_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic plo_ops_read,  // a new command
    input logic plo_ops_setup,
    input logic plo_ops_convert,
    input logic plo_ops_check,
    input logic plo_ops_commit,
    input logic plo_ops_move,
    input logic plo_ops_final,
    input logic plo_ops_single,
    input logic plo_ops_finish,
    input logic plo_ops_insert,
    input logic plo_ops_replace,
    input logic plo_ops_query,
    // The route fields of the engine command stay unread here.
    // verilator lint_off UNUSEDSIGNAL
    input engine_cmd_t plo_ops_request,
    // verilator lint_on UNUSEDSIGNAL
    input logic [POSITION_W-1:0] plo_ops_first_dst_position,
    input logic [POSITION_W-1:0] plo_ops_commit_position,
    input bank_map_t bankmap_plo_map,
    input logic walk_ops_finished,
    input logic walk_ops_valid,
    input logic [CLASS_W-1:0] walk_ops_class,
    input logic [POSITION_W-1:0] walk_ops_position,
    output logic ops_plo_issue,
    output logic ops_plo_drained,
    output logic ops_plo_checks_clean,
    output logic ops_plo_check_failed,  // a CHECK answers uncorrectable now
    output logic ops_plo_failed,
    output slot_t ops_plo_err_slot,
    output logic ops_plo_moves_listed,
    output logic ops_plo_last_move,
    output logic [MOVE_CNT_W-1:0] ops_plo_moves,
    output logic ops_plo_commit_skipped,
    output logic ops_plo_any,
    output logic ops_plo_hit,
    output seq_t ops_plo_commit_seq,
    output logic ops_plo_update_valid,  // a moved rule's new place
    output logic [RULE_ID_W-1:0] ops_plo_update_id,
    output logic [CLASS_W-1:0] ops_plo_update_class,
    output logic [POSITION_W-1:0] ops_plo_update_position,
    output logic plo_cmd_op_valid,
    input logic cmd_plo_op_ready,
    output slot_op_t plo_cmd_op,
    input logic cmd_plo_resp_valid,
    // The moved bit of an answer only counts moves in sol_cmd.
    // verilator lint_off UNUSEDSIGNAL
    input slot_resp_t cmd_plo_resp
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int FLAT_W = BANK_W + ROW_IDX_W;
  localparam int MAX_MOVES = NUM_CLASSES / 2;
  localparam int LIST_IDX_W = $clog2(MAX_MOVES);
  localparam int LIST_COUNT_W = LIST_IDX_W + 1;
  localparam int MAX_IN_FLIGHT = 8;  // operations issued and not yet answered
  localparam int IN_FLIGHT_W = $clog2(MAX_IN_FLIGHT + 1);

  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [RULE_ID_W-1:0] rule_id_t;
  typedef logic [LIST_COUNT_W-1:0] list_count_t;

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

  typedef struct packed {
    logic check;
    logic commit;
  } op_tag_t;

  // Rank and row are fields of the position shifted by the entry width,
  // because E * w is the bank size.
  function automatic slot_t position_slot(position_t position, logic table_a6, bank_map_t map);
    table_e table_id;
    logic [FLAT_W-1:0] flat;
    bank_idx_t rank;
    slot_t slot;
    table_id = table_a6 ? TBL_A6 : TBL_A4;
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

  // REQUEST FIELDS
  logic       request_a6;
  logic [1:0] request_width_log2;

  assign request_a6 = plo_ops_request.table_id == TBL_A6;
  assign request_width_log2 = table_width_log2(plo_ops_request.table_id);

  // MOVE LIST
  list_count_t                 list_count_q;
  position_t   [MAX_MOVES-1:0] list_position_q;
  slot_t       [MAX_MOVES-1:0] list_slot_q;
  class_t      [MAX_MOVES-1:0] list_class_q;
  rule_id_t    [MAX_MOVES-1:0] list_owner_q;  // from the CHECK answers
  logic                        list_append;

  assign list_append = walk_ops_valid && !plo_ops_finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_count_q <= '0;
    end else if (plo_ops_setup) begin
      list_count_q <= '0;
    end else if (list_append) begin
      list_count_q <= list_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (list_append) begin
      list_position_q[LIST_IDX_W'(list_count_q)] <= walk_ops_position;
      list_slot_q[LIST_IDX_W'(list_count_q)] <= position_slot(
          walk_ops_position, request_a6, bankmap_plo_map
      );
      list_class_q[LIST_IDX_W'(list_count_q)] <= walk_ops_class;
    end
  end

  // FIXED SLOTS
  slot_t first_dst_slot_q;
  slot_t commit_slot_q;

  always_ff @(posedge clk) begin
    if (plo_ops_convert) begin
      first_dst_slot_q <= position_slot(plo_ops_first_dst_position, request_a6, bankmap_plo_map);
      commit_slot_q <= position_slot(plo_ops_commit_position, request_a6, bankmap_plo_map);
    end
  end

  // OPERATION ISSUE
  // Operations go out back to back, each as soon as the writer takes the one
  // before. A tag per operation in flight says what its answer carries, and
  // the writer answers in issue order.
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
  logic                          commit_skipped_q;
  logic        [  MAX_GROUP-1:0] write_valid;
  logic                          update_valid_q;
  rule_id_t                      update_id_q;
  class_t                        update_class_q;
  position_t                     update_position_q;

  assign op_accept = op_valid_q && cmd_plo_op_ready;
  assign op_free = !op_valid_q || op_accept;
  assign resp_fire = cmd_plo_resp_valid && tag_valid;
  assign drained = in_flight == '0 || (in_flight == IN_FLIGHT_W'(1) && resp_fire);
  // Only a failed CHECK changes the flow. A MOVE that finds its source
  // uncorrectable and the SKIPPED answers behind it run on as if clean,
  // because sol_cmd fails that command and freezes the table.
  assign check_failed = resp_fire && resp_tag.check && cmd_plo_resp.status == SOP_SHADOW_ERR
      && !failed_q;
  assign checks_clean = walk_ops_finished && list_index_q == list_count_q && drained && !failed_q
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
    if (plo_ops_check) begin
      issue_op.op  = SOP_CHECK;
      issue_op.src = list_source_slot;
      issue_op.dst = list_source_slot;
    end else if (plo_ops_move) begin
      issue_op.op = SOP_MOVE;
      issue_op.src = list_source_slot;
      issue_op.dst = move_first ? first_dst_slot_q : last_source_slot_q;
      issue_op.retire_moved = !move_first;
      issue_op.moved_to = move_first ? '0 : last_dest_slot_q;
    end else if (plo_ops_commit) begin
      issue_op.op  = SOP_INVALIDATE;
      issue_op.dst = commit_slot_q;
    end else if (plo_ops_final) begin
      if (plo_ops_insert) begin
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
    end else if (plo_ops_single) begin
      issue_op.dst = commit_slot_q;
      if (plo_ops_replace) begin
        issue_op.op = SOP_WRITE;
        issue_op.valid = write_valid;
      end else begin
        issue_op.op = SOP_HIT_QUERY;
        issue_op.hit_clear = plo_ops_request.hit_clear;
      end
    end
  end

  assign issue_tag.check  = plo_ops_check;
  assign issue_tag.commit = plo_ops_commit || plo_ops_single || (plo_ops_final && plo_ops_insert);

  // No CHECK goes out after one has failed, and the ones in flight drain.
  always_comb begin
    if (plo_ops_check) begin
      issue = op_free && tag_room && !failed_q && !check_failed && checks_left;
    end else if (plo_ops_commit || plo_ops_move || plo_ops_final || plo_ops_single) begin
      issue = op_free && tag_room;
    end else begin
      issue = 1'b0;
    end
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
    plo_cmd_op.x = plo_ops_request.x;
    plo_cmd_op.y = plo_ops_request.y;
    plo_cmd_op.ad = plo_ops_request.ad;
    plo_cmd_op.owner = OWNER_W'(plo_ops_request.rule_id);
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
    end else if (plo_ops_setup || (plo_ops_check && checks_clean)) begin
      list_index_q <= '0;
      move_total_q <= plo_ops_setup ? '0 : list_count_q;
    end else if (issue && (plo_ops_check || plo_ops_move)) begin
      list_index_q <= list_index_q + 1'b1;
    end
  end

  // A move overwrites the source of the move before it, and the last
  // source is retired by the commit WRITE or the final INVALIDATE. The map
  // takes a moved rule's place when its move goes out.
  always_ff @(posedge clk) begin
    if (issue && plo_ops_move) begin
      last_source_slot_q <= issue_op.src;
      last_dest_slot_q <= issue_op.dst;
      last_source_position_q <= list_position_q[LIST_IDX_W'(list_index_q)];
      update_id_q <= list_owner_q[LIST_IDX_W'(list_index_q)];
      update_class_q <= list_class_q[LIST_IDX_W'(list_index_q)];
      update_position_q <= move_first ? plo_ops_first_dst_position : last_source_position_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= issue && plo_ops_move;
    end
  end

  // RESPONSES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_answer_q <= '0;
      failed_q <= 1'b0;
    end else if (plo_ops_setup) begin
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
    end else if (plo_ops_read) begin
      any_op_q <= 1'b0;
    end else if (issue) begin
      any_op_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= 1'b0;
    end else if (plo_ops_setup) begin
      hit_q <= 1'b0;
    end else if (resp_fire && resp_tag.commit) begin
      hit_q <= cmd_plo_resp.hit && plo_ops_query;
    end
  end

  always_ff @(posedge clk) begin
    if ((resp_fire && resp_tag.commit) || check_failed) begin
      commit_seq_q <= cmd_plo_resp.stamp;
    end
  end

  // An insert whose commit was squashed behind a failed move leaves the rule
  // map alone, because the rule id is shared with the other ACL table.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_skipped_q <= 1'b0;
    end else if (plo_ops_setup) begin
      commit_skipped_q <= 1'b0;
    end else if (resp_fire && resp_tag.commit && cmd_plo_resp.status == SOP_SKIPPED) begin
      commit_skipped_q <= 1'b1;
    end
  end

  // ENGINE SIDE
  assign ops_plo_issue = issue;
  assign ops_plo_drained = drained;
  assign ops_plo_checks_clean = checks_clean;
  assign ops_plo_check_failed = check_failed;
  assign ops_plo_failed = failed_q;
  assign ops_plo_err_slot = cmd_plo_resp.err_slot;
  assign ops_plo_moves_listed = list_count_q != '0;
  assign ops_plo_last_move = list_index_q == move_total_q - 1'b1;
  assign ops_plo_moves = MOVE_CNT_W'(move_total_q);
  assign ops_plo_commit_skipped = commit_skipped_q
      || (resp_fire && resp_tag.commit && cmd_plo_resp.status == SOP_SKIPPED);
  assign ops_plo_any = any_op_q;
  assign ops_plo_hit = hit_q;
  assign ops_plo_commit_seq = commit_seq_q;
  assign ops_plo_update_valid = update_valid_q;
  assign ops_plo_update_id = update_id_q;
  assign ops_plo_update_class = update_class_q;
  assign ops_plo_update_position = update_position_q;

endmodule
