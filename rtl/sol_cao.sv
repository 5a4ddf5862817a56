// Route engine that places the routes of both route tables by CAO_OPT.
module sol_cao
  import sol_pkg::*;
  import sol_cao_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 cmd_cao_req_valid,
    output logic                 cao_cmd_req_ready,
    input  engine_cmd_t          cmd_cao_req,
    output logic                 cao_cmd_done,
    output engine_result_t       cao_cmd_result,
    output logic                 cao_cmd_result_stamped,
    output logic                 cao_cmd_op_valid,
    input  logic                 cmd_cao_op_ready,
    output slot_op_t             cao_cmd_op,
    input  logic                 cmd_cao_resp_valid,
    input  slot_resp_t           cmd_cao_resp,
    input  bank_map_t            bankmap_cao_map,
    input  logic                 cmd_cao_renumber_valid,
    input  renumber_t            cmd_cao_renumber,
    output logic                 cao_cmd_renumber_busy,
    output route_pos_t     [1:0] cao_cmd_pool_first,      // R4, R6
    output route_pos_t     [1:0] cao_cmd_pool_end,        // R4, R6
    output logic           [1:0] cao_cmd_table_used,      // R4, R6
    output logic                 cao_cmd_idle             // no command, bookkeeping or renumber
);

  localparam int MAX_LIST = V6_ADDR_W + 1;  // prefixes on one chain
  localparam int LIST_COUNT_W = $clog2(MAX_LIST + 1);
  localparam int FLAT_W = BANK_W + ROW_IDX_W;

  typedef logic [LIST_COUNT_W-1:0] list_count_t;

  function automatic trie_key_t length_mask(trie_len_t len);
    return ~({ROUTE_TRIE_W{1'b1}} >> len);
  endfunction

  cao_state_e        state;

  // REQUEST
  logic              request_accept;
  // verilator lint_off UNUSEDSIGNAL
  // The ACL fields of the command are not used by the route engine.
  engine_cmd_t       request_q;
  // verilator lint_on UNUSEDSIGNAL
  logic              request_r6;
  logic        [1:0] request_width_log2;
  trie_key_t         route_key_q;
  trie_len_t         route_len_q;

  // No command is taken while the trie rewrites its positions.
  assign cao_cmd_req_ready = state == C_IDLE && !cao_cmd_renumber_busy;
  assign request_accept = cmd_cao_req_valid && cao_cmd_req_ready;
  assign request_r6 = request_q.table_id == TBL_R6;
  assign request_width_log2 = table_width_log2(request_q.table_id);

  always_ff @(posedge clk) begin
    if (request_accept) begin
      request_q <= cmd_cao_req;
    end
  end

  // The trie key is the VRF and the first L address bits.
  always_ff @(posedge clk) begin
    if (state == C_START) begin
      route_len_q <= TRIE_LEN_W'(VRF_W) + TRIE_LEN_W'(request_q.prefix_len);
      route_key_q <= request_q.route_key & length_mask(
          TRIE_LEN_W'(VRF_W) + TRIE_LEN_W'(request_q.prefix_len)
      );
    end
  end

  // TRIE
  // verilator lint_off UNUSEDSIGNAL
  // The checker reads the whole command, and the decision only some answer fields.
  trie_cmd_t                     trie_cmd;
  trie_resp_t                    trie_resp;
  // verilator lint_on UNUSEDSIGNAL
  logic                          trie_cmd_valid;
  logic                          trie_cmd_ready;
  logic                          trie_resp_valid;
  logic                          visit_valid;
  logic                          edit_valid;
  trie_edit_t                    edit;
  logic                          edit_take;
  chain_len_t   [           1:0] root_wt;

  // CHAIN STATE
  node_id_t                      edge_owner;  // owner of the pool edge from its CHECK
  logic                          hop_above;
  logic                          hop_go;
  logic         [MOVE_CNT_W-1:0] move_total_q;

  // DECISION STATE
  kind_e                         kind_q;
  status_e                       status_q;
  logic         [          31:0] detail_q;
  logic                          single_q;  // one operation at a present route
  logic                          forced_above_q;  // Case I
  logic                          forced_below_q;  // Case II
  logic                          hole_above_q;
  logic                          hop_q;  // the restore hop is under way
  logic                          side_above_q;
  node_id_t                      route_node_q;  // the route's node, present or to be
  route_pos_t                    route_pos_q;  // position of a present route
  route_pos_t                    edge_pos_q;
  route_pos_t                    first_dst_q;  // destination of the first move
  route_pos_t                    commit_pos_q;
  chain_len_t                    longest_q;  // longest chain at the start
  route_pos_t                    pool_first;
  route_pos_t                    pool_end;
  logic                          pool_empty;

  // REQUEST CONTEXT
  cao_request_t                  request_context;

  always_comb begin
    request_context.kind = kind_q;
    request_context.table_r6 = request_r6;
    request_context.key = route_key_q;
    request_context.len = route_len_q;
    request_context.status = status_q;
    request_context.single = single_q;
    request_context.forced_above = forced_above_q;
    request_context.forced_below = forced_below_q;
    request_context.hole_above = hole_above_q;
    request_context.hop = hop_q;
    request_context.route_pos = route_pos_q;
    request_context.edge_pos = edge_pos_q;
    request_context.commit_pos = commit_pos_q;
    request_context.move_total = move_total_q;
    request_context.longest = longest_q;
  end

  // POOL
  sol_cao_pool u_pool (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cao_pool_renumber_valid(cmd_cao_renumber_valid),
      .cao_pool_renumber      (cmd_cao_renumber),
      .cao_pool_table_r6      (request_r6),
      .cao_pool_update        (state == C_POOL),
      .cao_pool_hop           (hop_q),
      .cao_pool_insert        (kind_q == KIND_INSERT),
      .cao_pool_hole_above    (hole_above_q),
      .cao_pool_side_above    (side_above_q),
      .pool_cao_first         (pool_first),
      .pool_cao_end           (pool_end),
      .pool_cao_first_all     (cao_cmd_pool_first),
      .pool_cao_end_all       (cao_cmd_pool_end),
      .pool_cao_table_used    (cao_cmd_table_used)
  );

  assign pool_empty = pool_first == pool_end;

  // MOVE LIST
  // The chain to shift, in the order the walk found it (root first). Case I
  // and the ripple below the pool issue it forward, Case II and the ripple
  // above the pool backward.
  list_count_t list_count;
  node_id_t    list_last_node;
  list_count_t issue_index;
  route_pos_t  source_pos;
  logic        list_forward_q;
  logic        list_clear;
  logic        list_append;
  node_id_t    append_node;
  route_pos_t  append_pos;
  logic        list_load;
  logic        list_step;
  logic        list_load_ahead;
  logic        walk_start;
  logic        walk_edits;

  assign walk_start = trie_cmd_valid && trie_cmd_ready && trie_cmd.op == TRIE_WALK;
  assign walk_edits = state == C_WALK_MOVES || (kind_q == KIND_INSERT && forced_above_q);

  sol_cao_list #(
      .MAX_LIST(MAX_LIST)
  ) u_list (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cao_list_clear      (list_clear),
      .cao_list_append     (list_append),
      .cao_list_append_node(append_node),
      .cao_list_append_pos (append_pos),
      .cao_list_forward    (list_forward_q),
      .cao_list_load       (list_load),
      .cao_list_step       (list_step),
      .cao_list_load_ahead (list_load_ahead),
      .cao_list_first_dst  (first_dst_q),
      .cao_list_walk_start (walk_start),
      .cao_list_walk_edits (walk_edits),
      .trie_list_edit_take (edit_take),
      .list_cao_count      (list_count),
      .list_cao_last_node  (list_last_node),
      .list_cao_index      (issue_index),
      .list_cao_source_pos (source_pos),
      .list_trie_edit_valid(edit_valid),
      .list_trie_edit      (edit)
  );


  // TRIE COMMANDS
  logic         read_answer;
  logic         hcn_more;
  logic         member_valid;  // next wt_ptr member to read
  side_counts_t side_counts;

  sol_cao_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cao_seq_state          (state),
      .cao_seq_request        (request_context),
      .cao_seq_renumber_valid (cmd_cao_renumber_valid),
      .cao_seq_renumber       (cmd_cao_renumber),
      .cao_seq_renumber_limit (cao_cmd_pool_end),
      .seq_cao_renumber_busy  (cao_cmd_renumber_busy),
      .cao_seq_pool_first     (pool_first),
      .cao_seq_pool_end       (pool_end),
      .cao_seq_pool_empty     (pool_empty),
      .cao_seq_edge_owner     (edge_owner),
      .cao_seq_list_last_node (list_last_node),
      .list_seq_edit_valid    (edit_valid),
      .list_seq_edit          (edit),
      .seq_list_edit_take     (edit_take),
      .seq_cao_trie_cmd_valid (trie_cmd_valid),
      .seq_cao_trie_cmd_ready (trie_cmd_ready),
      .seq_cao_trie_cmd       (trie_cmd),
      .seq_cao_trie_resp_valid(trie_resp_valid),
      .seq_cao_trie_resp      (trie_resp),
      .seq_cao_visit_valid    (visit_valid),
      .seq_cao_root_wt        (root_wt),
      .seq_cao_list_clear     (list_clear),
      .seq_cao_list_append    (list_append),
      .seq_cao_append_node    (append_node),
      .seq_cao_append_pos     (append_pos),
      .seq_cao_hcn_more       (hcn_more),
      .seq_cao_side_counts    (side_counts),
      .seq_cao_member_valid   (member_valid),
      .seq_cao_hop_above      (hop_above),
      .seq_cao_hop_go         (hop_go)
  );

  assign read_answer = trie_resp_valid;

  // DECISION
  logic    present;
  status_e decide_status;
  logic    decide_single;

  assign present = trie_resp.place == PLACE_EXACT && trie_resp.is_prefix;

  always_comb begin
    decide_status = ST_OK;
    decide_single = 1'b0;
    case (kind_q)
      KIND_INSERT: begin
        if (present) begin
          decide_single = 1'b1;
        end else if (pool_empty) begin
          decide_status = ST_TABLE_FULL;
        end
      end
      default: begin
        if (!present) begin
          decide_status = ST_KEY_MISSING;
        end
        decide_single = kind_q == KIND_QUERY;
      end
    endcase
  end

  logic [CHAIN_W:0] side_above_count;
  logic [CHAIN_W:0] side_below_count;

  // r is one of the above ancestors and q takes its side, so they cancel.
  assign side_above_count = (CHAIN_W + 1)'(side_counts.ancestors_above)
      + (CHAIN_W + 1)'(side_counts.chain_above);
  assign side_below_count = (CHAIN_W + 1)'(side_counts.ancestors_below)
      + (CHAIN_W + 1)'(side_counts.chain_below)
      + (CHAIN_W + 1)'(forced_below_q && !forced_above_q);

  logic  start;
  logic  descent_answer;
  logic  side_above_next;
  kind_e kind_next;

  assign start = state == C_START;
  assign descent_answer = state == C_DESCEND_WAIT && read_answer;
  assign side_above_next = side_above_count < side_below_count
      || (side_above_count == side_below_count && !(forced_below_q && !forced_above_q));

  always_comb begin
    case (request_q.opcode)
      OP_ROUTE_INSERT: kind_next = KIND_INSERT;
      OP_ROUTE_DELETE: kind_next = KIND_DELETE;
      default: kind_next = KIND_QUERY;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= KIND_QUERY;
    end else if (start) begin
      kind_q <= kind_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_q <= 1'b0;
    end else if (start || state == C_DECIDE) begin
      single_q <= !start && decide_single;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forced_above_q <= 1'b0;
      forced_below_q <= 1'b0;
    end else if (start || descent_answer) begin
      forced_above_q <= descent_answer && (list_count != '0 || (list_append && visit_valid));
      forced_below_q <= descent_answer && trie_resp.below.valid
          && trie_resp.below.hcld_pos >= pool_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hole_above_q <= 1'b0;
    end else if (descent_answer || state == C_HOP) begin
      hole_above_q <= descent_answer ? trie_resp.pos < pool_first : hop_above;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_above_q <= 1'b1;
    end else if (state == C_SIDE) begin
      side_above_q <= side_above_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_forward_q <= 1'b1;
    end else if (state inside {C_START, C_DECIDE, C_RIPPLE, C_HOP}) begin
      list_forward_q <= (state == C_DECIDE) ? kind_q != KIND_INSERT || forced_above_q
          : (state == C_RIPPLE) ? !hole_above_q : 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      longest_q <= root_wt[request_r6];
    end
  end

  always_ff @(posedge clk) begin
    if (descent_answer) begin
      route_node_q <= trie_resp.new_node;
      route_pos_q  <= trie_resp.pos;
      edge_pos_q   <= (trie_resp.pos < pool_first) ? pool_first - 1'b1 : pool_end;
    end
  end

  // First destination: the side's pool edge, the hole, or the hop's edge
  always_ff @(posedge clk) begin
    if (state inside {C_SIDE, C_RIPPLE, C_HOP}) begin
      if (state == C_RIPPLE) begin
        first_dst_q <= route_pos_q;
      end else begin
        first_dst_q <= ((state == C_SIDE) ? side_above_next : !hop_above)
            ? pool_first : pool_end - 1'b1;
      end
    end
  end

  // OPERATION ISSUE
  logic                        issue;
  logic                        op_room;
  logic                        drained;
  logic                        check_failed;
  logic                        failed;  // a CHECK failed before this cycle
  logic                        checks_clean;
  logic                        checks_left;
  list_count_t                 check_total;
  logic                        move_first;
  logic                        move_last;
  route_pos_t                  last_source_pos_q;
  logic        [   FLAT_W-1:0] last_dest_pos_q;
  logic                        any_op;
  seq_t                        commit_seq;
  slot_t                       err_slot;
  logic                        hit;
  slot_op_e                    op_kind;
  logic        [   FLAT_W-1:0] op_src_pos;
  route_pos_t                  op_dst_pos;
  logic                        op_retire;
  logic        [MAX_GROUP-1:0] op_valid_rows;
  logic        [MAX_GROUP-1:0] route_rows;
  logic                        op_check;
  logic                        op_commit;
  logic                        insert_final;

  // The edge owner was checked already, so a delete leaves it out.
  assign check_total = list_count - list_count_t'(kind_q == KIND_DELETE && !hop_q
      && list_count != '0);
  assign checks_left = issue_index < check_total;
  assign checks_clean = !checks_left && drained && !failed && !check_failed;
  assign move_first = issue_index == '0;
  assign move_last = issue_index == list_count - 1'b1;
  assign insert_final = kind_q == KIND_INSERT && !hop_q;
  assign route_rows = request_r6 ? 4'b0011 : 4'b0001;

  assign list_load = state == C_LOAD || (state == C_CHECK && checks_clean);
  assign list_step = issue && (state == C_CHECK || state == C_MOVE);

  // In C_CHECK a step needs a CHECK left and a load needs none, so the
  // count alone tells them apart before the answers arrive.
  assign list_load_ahead = state == C_LOAD || (state == C_CHECK && !checks_left);

  always_comb begin
    op_kind = SOP_CHECK;
    op_src_pos = FLAT_W'(source_pos);
    op_dst_pos = source_pos;
    op_retire = 1'b0;
    op_valid_rows = '0;
    case (state)
      C_EDGE_CHECK: begin
        op_src_pos = FLAT_W'(edge_pos_q);
        op_dst_pos = edge_pos_q;
      end
      C_COMMIT: begin
        op_kind = SOP_INVALIDATE;
        op_dst_pos = route_pos_q;
      end
      C_MOVE: begin
        op_kind = SOP_MOVE;
        op_dst_pos = move_first ? first_dst_q : last_source_pos_q;
        op_retire = !move_first;
      end
      C_FINAL: begin
        op_kind = insert_final ? SOP_WRITE : SOP_INVALIDATE;
        op_dst_pos = (list_count != '0) ? last_source_pos_q : first_dst_q;
        op_retire = list_count != '0;
        if (insert_final) begin
          op_valid_rows = route_rows;
        end
      end
      // A present key is rewritten whole, under the node that holds it, so
      // the rewrite needs no shadow word.
      C_SINGLE: begin
        op_kind = (kind_q == KIND_INSERT) ? SOP_AD_WRITE : SOP_HIT_QUERY;
        op_dst_pos = route_pos_q;
        if (kind_q == KIND_INSERT) begin
          op_valid_rows = route_rows;
        end
      end
      default: ;
    endcase
  end

  assign op_check  = state == C_CHECK || state == C_EDGE_CHECK;
  assign op_commit = state == C_COMMIT || state == C_SINGLE || (state == C_FINAL && insert_final);

  // No CHECK goes out after one has failed, and the ones in flight drain.
  always_comb begin
    case (state)
      C_CHECK: issue = op_room && !failed && !check_failed && checks_left;
      C_EDGE_CHECK, C_COMMIT, C_MOVE, C_FINAL, C_SINGLE: issue = op_room;
      default: issue = 1'b0;
    endcase
  end

  sol_cao_ops u_ops (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cao_ops_start       (state == C_START),
      .cao_ops_hop_start   (state == C_HOP),
      .cao_ops_hop         (hop_q),
      .cao_ops_query       (kind_q == KIND_QUERY),
      .cao_ops_table_r6    (request_r6),
      .bankmap_cao_map     (bankmap_cao_map),
      .cao_ops_issue       (issue),
      .cao_ops_kind        (op_kind),
      .cao_ops_src_pos     (op_src_pos),
      .cao_ops_dst_pos     (FLAT_W'(op_dst_pos)),
      .cao_ops_moved_pos   (last_dest_pos_q),
      .cao_ops_retire      (op_retire),
      .cao_ops_valid_rows  (op_valid_rows),
      .cao_ops_hit_clear   (state == C_SINGLE && request_q.hit_clear),
      .cao_ops_check       (op_check),
      .cao_ops_edge_owner  (state == C_EDGE_CHECK),
      .cao_ops_commit      (op_commit),
      .cao_ops_width_log2  (request_width_log2),
      .cao_ops_x           (request_q.x),
      .cao_ops_y           (request_q.y),
      .cao_ops_ad          (request_q.ad),
      .cao_ops_owner       (route_node_q),
      .ops_cao_room        (op_room),
      .ops_cao_drained     (drained),
      .ops_cao_check_failed(check_failed),
      .ops_cao_failed      (failed),
      .ops_cao_edge_owner  (edge_owner),
      .ops_cao_any         (any_op),
      .ops_cao_hit         (hit),
      .ops_cao_commit_seq  (commit_seq),
      .ops_cao_err_slot    (err_slot),
      .cao_cmd_op_valid    (cao_cmd_op_valid),
      .cmd_cao_op_ready    (cmd_cao_op_ready),
      .cao_cmd_op          (cao_cmd_op),
      .cmd_cao_resp_valid  (cmd_cao_resp_valid),
      .cmd_cao_resp        (cmd_cao_resp)
  );

  // Moves and their sources
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_total_q <= '0;
    end else if (start || (issue && state == C_MOVE)) begin
      move_total_q <= start ? '0 : move_total_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && state == C_MOVE) begin
      last_source_pos_q <= source_pos;
      last_dest_pos_q   <= FLAT_W'(op_dst_pos);
    end
  end

  always_ff @(posedge clk) begin
    if (issue && state == C_FINAL && insert_final) begin
      commit_pos_q <= op_dst_pos;
    end
  end

  // RESPONSES
  // A failed hop CHECK leaves the status alone, because the delete has
  // already committed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= ST_OK;
      detail_q <= '0;
    end else if (state == C_DECIDE) begin
      status_q <= decide_status;
      detail_q <= '0;
    end else if (check_failed) begin
      if (!hop_q) begin
        status_q <= ST_SHADOW_ERROR;
      end
      detail_q <= {16'd0, 8'(err_slot.bank), 8'(err_slot.row)};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hop_q <= 1'b0;
    end else if (start || (state == C_HOP && hop_go)) begin
      hop_q <= !start;
    end
  end


  // STATE
  sol_cao_ctrl u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cao_ctrl_accept       (request_accept),
      .cao_ctrl_request      (request_context),
      .cao_ctrl_decide_status(decide_status),
      .cao_ctrl_decide_single(decide_single),
      .cao_ctrl_route_at_edge(route_pos_q == edge_pos_q),
      .cao_ctrl_hop_go       (hop_go),
      .cao_ctrl_list_any     (list_count != '0),
      .cao_ctrl_move_last    (move_last),
      .cao_ctrl_trie_ready   (trie_cmd_ready),
      .cao_ctrl_trie_answer  (read_answer),
      .cao_ctrl_hcn_more     (hcn_more),
      .cao_ctrl_member_valid (member_valid),
      .cao_ctrl_issue        (issue),
      .cao_ctrl_drained      (drained),
      .cao_ctrl_failed       (failed),
      .cao_ctrl_check_failed (check_failed),
      .cao_ctrl_checks_clean (checks_clean),
      .ctrl_cao_state        (state)
  );

  assign cao_cmd_idle = state == C_IDLE && !cao_cmd_renumber_busy;

  // RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cao_cmd_done <= 1'b0;
      cao_cmd_result <= '0;
      cao_cmd_result_stamped <= 1'b0;
    end else begin
      cao_cmd_done <= state == C_FINISH;
      if (state == C_FINISH) begin
        cao_cmd_result.status <= status_q;
        cao_cmd_result.detail <= detail_q;
        cao_cmd_result.commit_seq <= any_op ? commit_seq : '0;
        cao_cmd_result.moves <= (status_q == ST_OK) ? move_total_q : '0;
        cao_cmd_result.hit <= status_q == ST_OK && hit;
        cao_cmd_result_stamped <= any_op;
      end
    end
  end

endmodule
