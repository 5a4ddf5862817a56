// Route engine that places the routes of both route tables by CAO_OPT.
module sol_cao
  import sol_pkg::*;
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
    input  logic           [1:0] cmd_cao_table_reset,     // R4, R6
    output logic           [1:0] cao_cmd_table_used,      // R4, R6
    output logic                 cao_cmd_idle             // no command or bookkeeping
);

  localparam int MAX_LIST = V6_ADDR_W + 1;  // prefixes on one chain
  localparam int LIST_COUNT_W = $clog2(MAX_LIST + 1);
  localparam int FLAT_W = BANK_W + ROW_IDX_W;
  localparam int BANK_COUNT_W = $clog2(NUM_BANKS + 1);
  localparam int ROUTE_COUNT_W = ROUTE_POS_W;

  typedef logic [LIST_COUNT_W-1:0] list_count_t;

  typedef enum logic [5:0] {
    C_IDLE,
    C_START,
    C_DESCEND,
    C_DESCEND_WAIT,
    C_DECIDE,
    C_HCN_READ,
    C_HCN_WAIT,
    C_WT_READ,
    C_WT_WAIT,
    C_SIDE,
    C_EDGE_CHECK,
    C_EDGE_WAIT,
    C_RIPPLE,
    C_RIPPLE_DESCEND,
    C_RIPPLE_WAIT,
    C_LOAD,
    C_CHECK,
    C_COMMIT,
    C_MOVE,
    C_FINAL,
    C_SINGLE,
    C_DRAIN,
    C_POOL,
    C_FINISH,
    C_WALK_ROUTE,
    C_WALK_ROUTE_WAIT,
    C_WALK_MOVES,
    C_WALK_MOVES_WAIT,
    C_RESTORE,
    C_RESTORE_WAIT,
    C_RESTORE_READ,
    C_RESTORE_READ_WAIT,
    C_HOP
  } state_e;

  typedef enum logic [1:0] {
    KIND_INSERT,
    KIND_DELETE,
    KIND_QUERY
  } kind_e;

  typedef enum logic [1:0] {
    VISIT_NONE,
    VISIT_ANCESTORS,  // insert: above-pool ancestors listed, both sides counted
    VISIT_RIPPLE,     // ancestors of the pool edge short of the hole
    VISIT_RESTORE     // members of the restore chain
  } visit_mode_e;

  function automatic table_e route_table(logic table_r6);
    return table_r6 ? TBL_R6 : TBL_R4;
  endfunction

  function automatic trie_key_t length_mask(trie_len_t len);
    return ~({ROUTE_TRIE_W{1'b1}} >> len);
  endfunction

  state_e            state_q;
  state_e            state_next;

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

  assign cao_cmd_req_ready = state_q == C_IDLE;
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
    if (state_q == C_START) begin
      route_len_q <= TRIE_LEN_W'(VRF_W) + TRIE_LEN_W'(request_q.prefix_len);
      route_key_q <= request_q.route_key & length_mask(
          TRIE_LEN_W'(VRF_W) + TRIE_LEN_W'(request_q.prefix_len)
      );
    end
  end

  // TABLE SIZES
  logic       [1:0][BANK_COUNT_W-1:0] bank_count;
  route_pos_t [1:0]                   entry_count;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      table_e table_id;
      table_id = route_table(1'(index));
      bank_count[index] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bankmap_cao_map[bank].assigned && bankmap_cao_map[bank].table_id == table_id) begin
          bank_count[index] = bank_count[index] + 1'b1;
        end
      end
      entry_count[index] = route_pos_t'(bank_count[index]) <<
          (ROW_IDX_W - int'(table_width_log2(table_id)));
    end
  end

  // TRIE
  logic              trie_cmd_valid;
  logic              trie_cmd_ready;
  trie_cmd_t         trie_cmd;
  logic              trie_resp_valid;
  trie_resp_t        trie_resp;
  logic              visit_valid;
  trie_visit_t       visit;
  logic              edit_valid;
  trie_edit_t        edit;
  logic              edit_take;
  chain_len_t  [1:0] root_wt;

  sol_trie u_trie (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cao_trie_cmd_valid  (trie_cmd_valid),
      .trie_cao_cmd_ready  (trie_cmd_ready),
      .cao_trie_cmd        (trie_cmd),
      .trie_cao_resp_valid (trie_resp_valid),
      .trie_cao_resp       (trie_resp),
      .trie_cao_visit_valid(visit_valid),
      .trie_cao_visit      (visit),
      .cao_trie_edit_valid (edit_valid),
      .cao_trie_edit       (edit),
      .trie_cao_edit_take  (edit_take),
      .cao_trie_table_reset(cmd_cao_table_reset),
      .trie_cao_root_wt    (root_wt)
  );

  // CHAIN STATE
  node_id_t                    edge_owner_q;  // owner of the pool edge from its CHECK
  logic                        hop_above;
  logic                        hop_go;
  logic       [MOVE_CNT_W-1:0] move_total_q;
  logic                        below_violator;  // restore chain
  logic                        above_violator;
  logic                        first_above_valid;
  node_id_t                    first_above_node;
  route_pos_t                  first_above_pos;
  logic                        last_below_valid;
  node_id_t                    last_below_node;
  route_pos_t                  last_below_pos;

  // DECISION STATE
  kind_e                       kind_q;
  status_e                     status_q;
  logic       [          31:0] detail_q;
  logic                        single_q;  // one operation at a present route
  logic                        forced_above_q;  // Case I
  logic                        forced_below_q;  // Case II
  logic                        hole_above_q;
  logic                        hop_q;  // the restore hop is under way
  logic                        side_above_q;
  node_id_t                    route_node_q;  // the route's node, present or to be
  route_pos_t                  route_pos_q;  // position of a present route
  route_pos_t                  edge_pos_q;
  route_pos_t                  first_dst_q;  // destination of the first move
  route_pos_t                  commit_pos_q;
  chain_len_t                  longest_q;  // longest chain at the start
  route_pos_t                  pool_first;
  route_pos_t                  pool_end;
  logic                        pool_empty;

  // POOL
  route_pos_t [           1:0] pool_first_q;
  route_pos_t [           1:0] pool_end_q;
  logic                        pool_update;
  logic                        pool_first_up;
  logic                        pool_first_down;
  logic                        pool_end_up;
  logic                        pool_end_down;

  assign pool_first = pool_first_q[request_r6];
  assign pool_end = pool_end_q[request_r6];
  assign pool_empty = pool_first == pool_end;
  assign pool_update = state_q == C_POOL;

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
    end else if (kind_q == KIND_INSERT) begin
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
        if (cmd_cao_table_reset[index]) begin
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
        if (cmd_cao_table_reset[index]) begin
          routes_q[index] <= '0;
        end else if (pool_update && !hop_q && request_r6 == 1'(index)) begin
          routes_q[index] <= (kind_q == KIND_INSERT) ? routes_q[index] + 1'b1
                                                     : routes_q[index] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      cao_cmd_table_used[index] = routes_q[index] != '0;
    end
  end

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
  logic        walk_start;
  logic        walk_edits;

  assign walk_start = trie_cmd_valid && trie_cmd_ready && trie_cmd.op == TRIE_WALK;
  assign walk_edits = state_q == C_WALK_MOVES || (kind_q == KIND_INSERT && forced_above_q);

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

  // VISITS AND READS
  visit_mode_e               visit_mode_q;
  logic                      visit_above;
  logic                      read_answer;
  logic                      hcn_more;
  logic        [CHAIN_W-1:0] ancestors_above_q;
  logic        [CHAIN_W-1:0] ancestors_below_q;
  logic        [CHAIN_W-1:0] chain_above_q;
  logic        [CHAIN_W-1:0] chain_below_q;
  logic                      member_valid_q;  // next wt_ptr member to read
  node_id_t                  member_q;
  node_id_t                  skip_node_q;  // Case II: ck is left out of the side count

  assign visit_above = visit.pos < pool_first;
  assign read_answer = trie_resp_valid;
  assign hcn_more = trie_resp.below.valid && ((kind_q == KIND_DELETE)
      ? trie_resp.below.hcld_pos > route_pos_q : trie_resp.below.hcld_pos >= pool_end);

  always_comb begin
    list_clear  = 1'b0;
    list_append = 1'b0;
    append_node = visit.node;
    append_pos  = visit.pos;
    case (state_q)
      C_START: list_clear = 1'b1;
      C_DESCEND_WAIT: begin
        list_append = visit_valid && visit_mode_q == VISIT_ANCESTORS && visit_above;
      end
      C_DECIDE: begin
        append_node = trie_resp.below.hcld_ptr;
        append_pos  = trie_resp.below.hcld_pos;
        list_append = kind_q == KIND_INSERT && forced_below_q && !forced_above_q;
      end
      C_HCN_WAIT: begin
        append_node = trie_resp.below.hcld_ptr;
        append_pos  = trie_resp.below.hcld_pos;
        list_append = read_answer && hcn_more;
      end
      C_RIPPLE: begin
        append_node = edge_owner_q;
        append_pos  = edge_pos_q;
        list_clear  = 1'b1;
        list_append = hole_above_q;
      end
      C_RIPPLE_WAIT: begin
        if (visit_valid) begin
          list_append = visit.pos < route_pos_q;
          list_clear  = !list_append;
        end else if (read_answer) begin
          append_node = edge_owner_q;
          append_pos  = edge_pos_q;
          list_append = 1'b1;
        end
      end
      C_HOP: begin
        append_node = hop_above ? first_above_node : last_below_node;
        append_pos  = hop_above ? first_above_pos : last_below_pos;
        list_clear  = 1'b1;
        list_append = hop_go;
      end
      default: ;
    endcase
  end

  // Side counts of LC(q)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ancestors_above_q <= '0;
      ancestors_below_q <= '0;
      chain_above_q <= '0;
      chain_below_q <= '0;
    end else if (state_q == C_START) begin
      ancestors_above_q <= '0;
      ancestors_below_q <= '0;
      chain_above_q <= '0;
      chain_below_q <= '0;
    end else begin
      if (state_q == C_DESCEND_WAIT && visit_valid && visit_mode_q == VISIT_ANCESTORS) begin
        if (visit_above) begin
          ancestors_above_q <= ancestors_above_q + 1'b1;
        end else begin
          ancestors_below_q <= ancestors_below_q + 1'b1;
        end
      end
      if (state_q == C_WT_WAIT && read_answer && !(forced_below_q && trie_resp.node == skip_node_q))
          begin
        if (trie_resp.pos < pool_first) begin
          chain_above_q <= chain_above_q + 1'b1;
        end else begin
          chain_below_q <= chain_below_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_append) begin
      skip_node_q <= append_node;
    end
  end

  // wt_ptr chain from the route's place
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_valid_q <= 1'b0;
      member_q <= '0;
    end else if (read_answer && state_q inside {C_DESCEND_WAIT, C_RESTORE_WAIT, C_WT_WAIT,
        C_RESTORE_READ_WAIT}) begin
      member_valid_q <= trie_resp.below.valid;
      member_q <= trie_resp.below.wt_ptr;
    end
  end

  // RESTORE CHAIN
  logic       chain_member;
  node_id_t   chain_node;
  route_pos_t chain_pos;
  chain_len_t chain_wt;

  always_comb begin
    chain_member = 1'b0;
    chain_node = visit.node;
    chain_pos = visit.pos;
    chain_wt = visit.wt;
    if (state_q == C_RESTORE_WAIT) begin
      chain_member = visit_valid && visit_mode_q == VISIT_RESTORE;
    end else if (state_q == C_RESTORE_READ_WAIT) begin
      chain_member = read_answer;
      chain_node = trie_resp.node;
      chain_pos = trie_resp.pos;
      chain_wt = trie_resp.below.wt;
    end
  end

  sol_cao_restore u_restore (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cao_restore_start            (state_q == C_RESTORE),
      .cao_restore_member           (chain_member),
      .cao_restore_node             (chain_node),
      .cao_restore_pos              (chain_pos),
      .cao_restore_wt               (chain_wt),
      .cao_restore_pool_first       (pool_first),
      .restore_cao_below_violator   (below_violator),
      .restore_cao_above_violator   (above_violator),
      .restore_cao_first_above_valid(first_above_valid),
      .restore_cao_first_above_node (first_above_node),
      .restore_cao_first_above_pos  (first_above_pos),
      .restore_cao_last_below_valid (last_below_valid),
      .restore_cao_last_below_node  (last_below_node),
      .restore_cao_last_below_pos   (last_below_pos)
  );

  // The hop goes from next to the pool and only within the move cap.
  chain_len_t longest;
  logic       within_cap;

  assign hop_above = !below_violator;
  assign longest = (root_wt[request_r6] > longest_q) ? root_wt[request_r6] : longest_q;
  assign within_cap = move_total_q < MOVE_CNT_W'(longest);

  always_comb begin
    hop_go = 1'b0;
    if (below_violator) begin
      hop_go = last_below_valid && last_below_pos == pool_end;
    end else if (above_violator) begin
      hop_go = first_above_valid && first_above_pos == pool_first - 1'b1;
    end
    hop_go = hop_go && !pool_empty && within_cap;
  end

  // TRIE COMMANDS
  always_comb begin
    trie_cmd_valid = 1'b0;
    trie_cmd = '0;
    trie_cmd.table_r6 = request_r6;
    trie_cmd.key = route_key_q;
    trie_cmd.len = route_len_q;
    case (state_q)
      C_DESCEND, C_RESTORE: begin
        trie_cmd_valid = 1'b1;
        trie_cmd.op = TRIE_DESCEND;
      end
      C_HCN_READ: begin
        trie_cmd_valid = 1'b1;
        trie_cmd.op = TRIE_READ;
        trie_cmd.node = list_last_node;
      end
      C_WT_READ, C_RESTORE_READ: begin
        trie_cmd_valid = member_valid_q;
        trie_cmd.op = TRIE_READ;
        trie_cmd.node = member_q;
      end
      C_RIPPLE_DESCEND: begin
        trie_cmd_valid = 1'b1;
        trie_cmd.op = TRIE_DESCEND;
        trie_cmd.by_node = 1'b1;
        trie_cmd.node = edge_owner_q;
      end
      C_WALK_ROUTE: begin
        trie_cmd_valid = 1'b1;
        trie_cmd.op = TRIE_WALK;
        trie_cmd.walk = (kind_q == KIND_INSERT) ? WALK_INSERT : WALK_DELETE;
        trie_cmd.pos = (kind_q == KIND_INSERT) ? commit_pos_q : '0;
      end
      C_WALK_MOVES: begin
        trie_cmd_valid = 1'b1;
        trie_cmd.op = TRIE_WALK;
        trie_cmd.walk = WALK_MOVES;
        trie_cmd.by_node = 1'b1;
        trie_cmd.node = list_last_node;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_mode_q <= VISIT_NONE;
    end else if (trie_cmd_valid && trie_cmd_ready) begin
      case (state_q)
        C_DESCEND: visit_mode_q <= (kind_q == KIND_INSERT) ? VISIT_ANCESTORS : VISIT_NONE;
        C_RIPPLE_DESCEND: visit_mode_q <= VISIT_RIPPLE;
        C_RESTORE: visit_mode_q <= VISIT_RESTORE;
        default: visit_mode_q <= VISIT_NONE;
      endcase
    end
  end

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
  assign side_above_count = (CHAIN_W + 1)'(ancestors_above_q) + (CHAIN_W + 1)'(chain_above_q);
  assign side_below_count = (CHAIN_W + 1)'(ancestors_below_q) + (CHAIN_W + 1)'(chain_below_q)
      + (CHAIN_W + 1)'(forced_below_q && !forced_above_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= KIND_QUERY;
      single_q <= 1'b0;
      forced_above_q <= 1'b0;
      forced_below_q <= 1'b0;
      hole_above_q <= 1'b0;
      side_above_q <= 1'b1;
      list_forward_q <= 1'b1;
    end else begin
      case (state_q)
        C_START: begin
          case (request_q.opcode)
            OP_ROUTE_INSERT: kind_q <= KIND_INSERT;
            OP_ROUTE_DELETE: kind_q <= KIND_DELETE;
            default: kind_q <= KIND_QUERY;
          endcase
          single_q <= 1'b0;
          forced_above_q <= 1'b0;
          forced_below_q <= 1'b0;
          list_forward_q <= 1'b1;
        end
        C_DESCEND_WAIT: begin
          if (read_answer) begin
            forced_above_q <= list_count != '0 || (list_append && visit_valid);
            forced_below_q <= trie_resp.below.valid && trie_resp.below.hcld_pos >= pool_end;
            hole_above_q   <= trie_resp.pos < pool_first;
          end
        end
        C_DECIDE: begin
          single_q <= decide_single;
          list_forward_q <= kind_q != KIND_INSERT || forced_above_q;
        end
        C_SIDE: begin
          side_above_q <= side_above_count < side_below_count
              || (side_above_count == side_below_count && !(forced_below_q && !forced_above_q));
        end
        C_RIPPLE: list_forward_q <= !hole_above_q;
        C_HOP: begin
          hole_above_q   <= hop_above;
          list_forward_q <= 1'b1;
        end
        default:  ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      C_START: longest_q <= root_wt[request_r6];
      C_DESCEND_WAIT: begin
        if (read_answer) begin
          route_node_q <= trie_resp.new_node;
          route_pos_q  <= trie_resp.pos;
          edge_pos_q   <= (trie_resp.pos < pool_first) ? pool_first - 1'b1 : pool_end;
        end
      end
      C_SIDE: begin
        first_dst_q <= (side_above_count < side_below_count
            || (side_above_count == side_below_count && !(forced_below_q && !forced_above_q)))
            ? pool_first : pool_end - 1'b1;
      end
      C_RIPPLE: first_dst_q <= route_pos_q;
      C_HOP: first_dst_q <= hop_above ? pool_end - 1'b1 : pool_first;
      default: ;
    endcase
  end

  // OPERATION ISSUE
  logic                        issue;
  logic                        op_room;
  logic                        drained;
  logic                        check_failed;
  logic                        failed_q;
  logic                        checks_clean;
  logic                        checks_left;
  list_count_t                 check_total;
  logic                        move_first;
  logic                        move_last;
  route_pos_t                  last_source_pos_q;
  logic        [   FLAT_W-1:0] last_dest_pos_q;
  logic                        any_op_q;
  seq_t                        commit_seq_q;
  slot_t                       err_slot;
  logic                        hit_q;
  slot_op_e                    op_kind;
  logic        [   FLAT_W-1:0] op_src_pos;
  route_pos_t                  op_dst_pos;
  logic                        op_retire;
  logic        [MAX_GROUP-1:0] op_valid_rows;
  logic                        op_check;
  logic                        op_commit;
  logic                        insert_final;

  // The edge owner was checked already, so a delete leaves it out.
  assign check_total = list_count - list_count_t'(kind_q == KIND_DELETE && !hop_q
      && list_count != '0);
  assign checks_left = issue_index < check_total;
  assign checks_clean = !checks_left && drained && !failed_q && !check_failed;
  assign move_first = issue_index == '0;
  assign move_last = issue_index == list_count - 1'b1;
  assign insert_final = kind_q == KIND_INSERT && !hop_q;

  assign list_load = state_q == C_LOAD || (state_q == C_CHECK && checks_clean);
  assign list_step = issue && (state_q == C_CHECK || state_q == C_MOVE);

  always_comb begin
    op_kind = SOP_CHECK;
    op_src_pos = FLAT_W'(source_pos);
    op_dst_pos = source_pos;
    op_retire = 1'b0;
    op_valid_rows = '0;
    case (state_q)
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
          op_valid_rows = request_r6 ? 4'b0011 : 4'b0001;
        end
      end
      C_SINGLE: begin
        op_kind = (kind_q == KIND_INSERT) ? SOP_AD_WRITE : SOP_HIT_QUERY;
        op_dst_pos = route_pos_q;
      end
      default: ;
    endcase
  end

  assign op_check = state_q == C_CHECK || state_q == C_EDGE_CHECK;
  assign op_commit = state_q == C_COMMIT || state_q == C_SINGLE
      || (state_q == C_FINAL && insert_final);

  // No CHECK goes out after one has failed, and the ones in flight drain.
  always_comb begin
    case (state_q)
      C_CHECK: issue = op_room && !failed_q && !check_failed && checks_left;
      C_EDGE_CHECK, C_COMMIT, C_MOVE, C_FINAL, C_SINGLE: issue = op_room;
      default: issue = 1'b0;
    endcase
  end

  sol_cao_ops u_ops (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cao_ops_start       (state_q == C_START),
      .cao_ops_hop_start   (state_q == C_HOP),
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
      .cao_ops_hit_clear   (state_q == C_SINGLE && request_q.hit_clear),
      .cao_ops_check       (op_check),
      .cao_ops_edge_owner  (state_q == C_EDGE_CHECK),
      .cao_ops_commit      (op_commit),
      .cao_ops_width_log2  (request_width_log2),
      .cao_ops_x           (request_q.x),
      .cao_ops_y           (request_q.y),
      .cao_ops_ad          (request_q.ad),
      .cao_ops_owner       (route_node_q),
      .ops_cao_room        (op_room),
      .ops_cao_drained     (drained),
      .ops_cao_check_failed(check_failed),
      .ops_cao_failed      (failed_q),
      .ops_cao_edge_owner  (edge_owner_q),
      .ops_cao_any         (any_op_q),
      .ops_cao_hit         (hit_q),
      .ops_cao_commit_seq  (commit_seq_q),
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
    end else if (state_q == C_START) begin
      move_total_q <= '0;
    end else if (issue && state_q == C_MOVE) begin
      move_total_q <= move_total_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && state_q == C_MOVE) begin
      last_source_pos_q <= source_pos;
      last_dest_pos_q   <= FLAT_W'(op_dst_pos);
    end
  end

  always_ff @(posedge clk) begin
    if (issue && state_q == C_FINAL && insert_final) begin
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
    end else if (state_q == C_DECIDE) begin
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
    end else if (state_q == C_START) begin
      hop_q <= 1'b0;
    end else if (state_q == C_HOP && hop_go) begin
      hop_q <= 1'b1;
    end
  end

  // STATE
  logic walk_moves_needed;

  assign walk_moves_needed = list_count != '0 && (kind_q == KIND_DELETE || hop_q
      || forced_below_q && !forced_above_q);

  always_comb begin
    state_next = state_q;
    case (state_q)
      C_IDLE: if (request_accept) state_next = C_START;
      C_START: state_next = C_DESCEND;
      C_DESCEND: if (trie_cmd_ready) state_next = C_DESCEND_WAIT;
      C_DESCEND_WAIT: if (read_answer) state_next = C_DECIDE;
      C_DECIDE: begin
        if (decide_status != ST_OK) begin
          state_next = C_FINISH;
        end else if (decide_single) begin
          state_next = C_SINGLE;
        end else if (kind_q == KIND_DELETE) begin
          state_next = (route_pos_q == edge_pos_q) ? C_LOAD : C_EDGE_CHECK;
        end else if (forced_below_q && !forced_above_q) begin
          state_next = C_HCN_READ;
        end else begin
          state_next = C_WT_READ;
        end
      end
      C_HCN_READ: if (trie_cmd_ready) state_next = C_HCN_WAIT;
      C_HCN_WAIT: begin
        if (read_answer) begin
          if (hcn_more) begin
            state_next = C_HCN_READ;
          end else begin
            state_next = (kind_q == KIND_DELETE) ? C_LOAD : C_WT_READ;
          end
        end
      end
      C_WT_READ: begin
        if (!member_valid_q) begin
          state_next = C_SIDE;
        end else if (trie_cmd_ready) begin
          state_next = C_WT_WAIT;
        end
      end
      C_WT_WAIT: if (read_answer) state_next = C_WT_READ;
      C_SIDE: state_next = C_LOAD;
      C_EDGE_CHECK: if (issue) state_next = C_EDGE_WAIT;
      C_EDGE_WAIT: begin
        if (drained) begin
          state_next = (failed_q || check_failed) ? C_FINISH : C_RIPPLE;
        end
      end
      C_RIPPLE: state_next = hole_above_q ? C_HCN_READ : C_RIPPLE_DESCEND;
      C_RIPPLE_DESCEND: if (trie_cmd_ready) state_next = C_RIPPLE_WAIT;
      C_RIPPLE_WAIT: if (read_answer) state_next = C_LOAD;
      C_LOAD: state_next = C_CHECK;
      C_CHECK: begin
        if (failed_q || check_failed) begin
          state_next = C_DRAIN;
        end else if (checks_clean) begin
          if (kind_q == KIND_DELETE && !hop_q) begin
            state_next = C_COMMIT;
          end else begin
            state_next = (list_count != '0) ? C_MOVE : C_FINAL;
          end
        end
      end
      C_COMMIT: if (issue) state_next = (list_count != '0) ? C_MOVE : C_DRAIN;
      C_MOVE: if (issue && move_last) state_next = C_FINAL;
      C_FINAL, C_SINGLE: if (issue) state_next = C_DRAIN;
      C_DRAIN: begin
        if (drained) begin
          state_next = (single_q || failed_q) ? C_FINISH : C_POOL;
        end
      end
      C_POOL: begin
        if (kind_q == KIND_DELETE && !hop_q) begin
          state_next = C_WALK_ROUTE;
        end else begin
          state_next = C_FINISH;
        end
      end
      C_FINISH: begin
        if (status_q != ST_OK || single_q || (hop_q && failed_q)) begin
          state_next = C_IDLE;
        end else if (hop_q) begin
          state_next = C_WALK_MOVES;
        end else if (kind_q == KIND_INSERT) begin
          state_next = C_WALK_ROUTE;
        end else begin
          state_next = C_IDLE;
        end
      end
      C_WALK_ROUTE: if (trie_cmd_ready) state_next = C_WALK_ROUTE_WAIT;
      C_WALK_ROUTE_WAIT: begin
        if (read_answer) begin
          if (walk_moves_needed) begin
            state_next = C_WALK_MOVES;
          end else begin
            state_next = (kind_q == KIND_DELETE) ? C_RESTORE : C_IDLE;
          end
        end
      end
      C_WALK_MOVES: if (trie_cmd_ready) state_next = C_WALK_MOVES_WAIT;
      C_WALK_MOVES_WAIT: begin
        if (read_answer) begin
          state_next = (kind_q == KIND_DELETE && !hop_q) ? C_RESTORE : C_IDLE;
        end
      end
      C_RESTORE: if (trie_cmd_ready) state_next = C_RESTORE_WAIT;
      C_RESTORE_WAIT: if (read_answer) state_next = C_RESTORE_READ;
      C_RESTORE_READ: begin
        if (!member_valid_q) begin
          state_next = C_HOP;
        end else if (trie_cmd_ready) begin
          state_next = C_RESTORE_READ_WAIT;
        end
      end
      C_RESTORE_READ_WAIT: if (read_answer) state_next = C_RESTORE_READ;
      C_HOP: state_next = hop_go ? C_LOAD : C_FINISH;
      default: state_next = C_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= C_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  assign cao_cmd_idle = state_q == C_IDLE;

  // RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cao_cmd_done <= 1'b0;
      cao_cmd_result <= '0;
      cao_cmd_result_stamped <= 1'b0;
    end else begin
      cao_cmd_done <= state_q == C_FINISH;
      if (state_q == C_FINISH) begin
        cao_cmd_result.status <= status_q;
        cao_cmd_result.detail <= detail_q;
        cao_cmd_result.commit_seq <= any_op_q ? commit_seq_q : '0;
        cao_cmd_result.moves <= (status_q == ST_OK) ? move_total_q : '0;
        cao_cmd_result.hit <= status_q == ST_OK && hit_q;
        cao_cmd_result_stamped <= any_op_q;
      end
    end
  end

endmodule
