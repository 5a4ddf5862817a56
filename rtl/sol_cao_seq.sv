// Trie commands of the route engine, with the visits and reads they return.
module sol_cao_seq
  import sol_pkg::*;
  import sol_cao_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  cao_state_e         cao_seq_state,
    // verilator lint_off UNUSEDSIGNAL
    // The status, single and hop fields are for the controller.
    input  cao_request_t       cao_seq_request,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               cao_seq_renumber_valid,
    input  renumber_t          cao_seq_renumber,
    input  route_pos_t   [1:0] cao_seq_renumber_limit,   // R4, R6
    output logic               seq_cao_renumber_busy,
    input  route_pos_t         cao_seq_pool_first,
    input  route_pos_t         cao_seq_pool_end,
    input  logic               cao_seq_pool_empty,
    input  node_id_t           cao_seq_edge_owner,
    input  node_id_t           cao_seq_list_last_node,
    input  logic               list_seq_edit_valid,
    input  trie_edit_t         list_seq_edit,
    output logic               seq_list_edit_take,
    output logic               seq_cao_trie_cmd_valid,
    output logic               seq_cao_trie_cmd_ready,
    output trie_cmd_t          seq_cao_trie_cmd,
    output logic               seq_cao_trie_resp_valid,
    output trie_resp_t         seq_cao_trie_resp,
    output logic               seq_cao_visit_valid,
    output chain_len_t   [1:0] seq_cao_root_wt,
    output logic               seq_cao_list_clear,
    output logic               seq_cao_list_append,
    output node_id_t           seq_cao_append_node,
    output route_pos_t         seq_cao_append_pos,
    output logic               seq_cao_hcn_more,
    output side_counts_t       seq_cao_side_counts,
    output logic               seq_cao_member_valid,
    output logic               seq_cao_hop_above,
    output logic               seq_cao_hop_go
);

  logic              hop_above;
  logic              hop_go;
  logic              below_violator;  // restore chain
  logic              above_violator;
  logic              first_above_valid;
  node_id_t          first_above_node;
  route_pos_t        first_above_pos;
  logic              last_below_valid;
  node_id_t          last_below_node;
  route_pos_t        last_below_pos;
  logic              list_clear;
  logic              list_append;
  node_id_t          append_node;
  route_pos_t        append_pos;

  // TRIE
  logic              trie_cmd_valid;
  logic              trie_cmd_ready;
  trie_cmd_t         trie_cmd;
  logic              trie_resp_valid;
  trie_resp_t        trie_resp;
  logic              visit_valid;
  trie_visit_t       visit;
  chain_len_t  [1:0] root_wt;

  sol_trie u_trie (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cao_trie_cmd_valid     (trie_cmd_valid),
      .trie_cao_cmd_ready     (trie_cmd_ready),
      .cao_trie_cmd           (trie_cmd),
      .trie_cao_resp_valid    (trie_resp_valid),
      .trie_cao_resp          (trie_resp),
      .trie_cao_visit_valid   (visit_valid),
      .trie_cao_visit         (visit),
      .cao_trie_edit_valid    (list_seq_edit_valid),
      .cao_trie_edit          (list_seq_edit),
      .trie_cao_edit_take     (seq_list_edit_take),
      .cao_trie_renumber_valid(cao_seq_renumber_valid),
      .cao_trie_renumber      (cao_seq_renumber),
      .cao_trie_renumber_limit(cao_seq_renumber_limit),
      .trie_cao_renumber_busy (seq_cao_renumber_busy),
      .trie_cao_root_wt       (root_wt)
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

  assign visit_above = visit.pos < cao_seq_pool_first;
  assign read_answer = trie_resp_valid;
  assign hcn_more = trie_resp.below.valid && ((cao_seq_request.kind == KIND_DELETE)
      ? trie_resp.below.hcld_pos > cao_seq_request.route_pos
      : trie_resp.below.hcld_pos >= cao_seq_pool_end);

  always_comb begin
    list_clear  = 1'b0;
    list_append = 1'b0;
    append_node = visit.node;
    append_pos  = visit.pos;
    case (cao_seq_state)
      C_START: list_clear = 1'b1;
      C_DESCEND_WAIT: begin
        list_append = visit_valid && visit_mode_q == VISIT_ANCESTORS && visit_above;
      end
      C_DECIDE: begin
        append_node = trie_resp.below.hcld_ptr;
        append_pos = trie_resp.below.hcld_pos;
        list_append = cao_seq_request.kind == KIND_INSERT && cao_seq_request.forced_below
            && !cao_seq_request.forced_above;
      end
      C_HCN_WAIT: begin
        append_node = trie_resp.below.hcld_ptr;
        append_pos  = trie_resp.below.hcld_pos;
        list_append = read_answer && hcn_more;
      end
      C_RIPPLE: begin
        append_node = cao_seq_edge_owner;
        append_pos  = cao_seq_request.edge_pos;
        list_append = cao_seq_request.hole_above;
      end
      C_RIPPLE_WAIT: begin
        if (visit_valid) begin
          list_append = visit.pos < cao_seq_request.route_pos;
          list_clear  = !list_append;
        end else if (read_answer) begin
          append_node = cao_seq_edge_owner;
          append_pos  = cao_seq_request.edge_pos;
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
  logic count_start;
  logic ancestor_count;
  logic chain_count;
  logic chain_above;

  assign count_start = cao_seq_state == C_START;
  assign ancestor_count = cao_seq_state == C_DESCEND_WAIT && visit_valid
      && visit_mode_q == VISIT_ANCESTORS;
  assign chain_count = cao_seq_state == C_WT_WAIT && read_answer
      && !(cao_seq_request.forced_below && trie_resp.node == skip_node_q);
  assign chain_above = trie_resp.pos < cao_seq_pool_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ancestors_above_q <= '0;
    end else if (count_start || (ancestor_count && visit_above)) begin
      ancestors_above_q <= count_start ? '0 : ancestors_above_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ancestors_below_q <= '0;
    end else if (count_start || (ancestor_count && !visit_above)) begin
      ancestors_below_q <= count_start ? '0 : ancestors_below_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_above_q <= '0;
    end else if (count_start || (chain_count && chain_above)) begin
      chain_above_q <= count_start ? '0 : chain_above_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_below_q <= '0;
    end else if (count_start || (chain_count && !chain_above)) begin
      chain_below_q <= count_start ? '0 : chain_below_q + 1'b1;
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
    end else if (read_answer && cao_seq_state inside {C_DESCEND_WAIT, C_RESTORE_WAIT, C_WT_WAIT,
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
    if (cao_seq_state == C_RESTORE_WAIT) begin
      chain_member = visit_valid && visit_mode_q == VISIT_RESTORE;
    end else if (cao_seq_state == C_RESTORE_READ_WAIT) begin
      chain_member = read_answer;
      chain_node = trie_resp.node;
      chain_pos = trie_resp.pos;
      chain_wt = trie_resp.below.wt;
    end
  end

  sol_cao_restore u_restore (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cao_restore_start            (cao_seq_state == C_RESTORE),
      .cao_restore_member           (chain_member),
      .cao_restore_node             (chain_node),
      .cao_restore_pos              (chain_pos),
      .cao_restore_wt               (chain_wt),
      .cao_restore_pool_first       (cao_seq_pool_first),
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
  chain_len_t root_longest;
  chain_len_t longest;
  logic       within_cap;

  assign hop_above = !below_violator;
  assign root_longest = root_wt[cao_seq_request.table_r6];
  assign longest = (root_longest > cao_seq_request.longest) ? root_longest
      : cao_seq_request.longest;
  assign within_cap = cao_seq_request.move_total < MOVE_CNT_W'(longest);

  always_comb begin
    hop_go = 1'b0;
    if (below_violator) begin
      hop_go = last_below_valid && last_below_pos == cao_seq_pool_end;
    end else if (above_violator) begin
      hop_go = first_above_valid && first_above_pos == cao_seq_pool_first - 1'b1;
    end
    hop_go = hop_go && !cao_seq_pool_empty && within_cap;
  end

  // TRIE COMMANDS
  always_comb begin
    trie_cmd_valid = 1'b0;
    trie_cmd = '0;
    trie_cmd.table_r6 = cao_seq_request.table_r6;
    trie_cmd.key = cao_seq_request.key;
    trie_cmd.len = cao_seq_request.len;
    case (cao_seq_state)
      C_DESCEND, C_RESTORE: begin
        trie_cmd_valid = 1'b1;
        trie_cmd.op = TRIE_DESCEND;
      end
      C_HCN_READ: begin
        trie_cmd_valid = 1'b1;
        trie_cmd.op = TRIE_READ;
        trie_cmd.node = cao_seq_list_last_node;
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
        trie_cmd.node = cao_seq_edge_owner;
      end
      C_WALK_ROUTE: begin
        trie_cmd_valid = 1'b1;
        trie_cmd.op = TRIE_WALK;
        trie_cmd.walk = (cao_seq_request.kind == KIND_INSERT) ? WALK_INSERT : WALK_DELETE;
        trie_cmd.pos = (cao_seq_request.kind == KIND_INSERT) ? cao_seq_request.commit_pos : '0;
      end
      C_WALK_MOVES: begin
        trie_cmd_valid = 1'b1;
        trie_cmd.op = TRIE_WALK;
        trie_cmd.walk = WALK_MOVES;
        trie_cmd.by_node = 1'b1;
        trie_cmd.node = cao_seq_list_last_node;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_mode_q <= VISIT_NONE;
    end else if (trie_cmd_valid && trie_cmd_ready) begin
      case (cao_seq_state)
        C_DESCEND:
        visit_mode_q <= (cao_seq_request.kind == KIND_INSERT) ? VISIT_ANCESTORS : VISIT_NONE;
        C_RIPPLE_DESCEND: visit_mode_q <= VISIT_RIPPLE;
        C_RESTORE: visit_mode_q <= VISIT_RESTORE;
        default: visit_mode_q <= VISIT_NONE;
      endcase
    end
  end

  assign seq_cao_trie_cmd_valid = trie_cmd_valid;
  assign seq_cao_trie_cmd_ready = trie_cmd_ready;
  assign seq_cao_trie_cmd = trie_cmd;
  assign seq_cao_trie_resp_valid = trie_resp_valid;
  assign seq_cao_trie_resp = trie_resp;
  assign seq_cao_visit_valid = visit_valid;
  assign seq_cao_root_wt = root_wt;
  assign seq_cao_list_clear = list_clear;
  assign seq_cao_list_append = list_append;
  assign seq_cao_append_node = append_node;
  assign seq_cao_append_pos = append_pos;
  assign seq_cao_hcn_more = hcn_more;
  assign seq_cao_member_valid = member_valid_q;
  assign seq_cao_hop_above = hop_above;
  assign seq_cao_hop_go = hop_go;

  always_comb begin
    seq_cao_side_counts.ancestors_above = ancestors_above_q;
    seq_cao_side_counts.ancestors_below = ancestors_below_q;
    seq_cao_side_counts.chain_above     = chain_above_q;
    seq_cao_side_counts.chain_below     = chain_below_q;
  end

endmodule
