// Controller state of the route engine.
module sol_cao_ctrl
  import sol_pkg::*;
  import sol_cao_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       cao_ctrl_request,        // request taken
    input  kind_e      cao_ctrl_kind,
    input  status_e    cao_ctrl_decide_status,
    input  logic       cao_ctrl_decide_single,
    input  status_e    cao_ctrl_status,
    input  logic       cao_ctrl_single,
    input  logic       cao_ctrl_route_at_edge,  // a deleted route sits at the pool edge
    input  logic       cao_ctrl_forced_above,
    input  logic       cao_ctrl_forced_below,
    input  logic       cao_ctrl_hole_above,
    input  logic       cao_ctrl_hop,
    input  logic       cao_ctrl_hop_go,
    input  logic       cao_ctrl_list_any,       // the move list holds a node
    input  logic       cao_ctrl_move_last,
    input  logic       cao_ctrl_trie_ready,
    input  logic       cao_ctrl_trie_answer,
    input  logic       cao_ctrl_hcn_more,
    input  logic       cao_ctrl_member_valid,
    input  logic       cao_ctrl_issue,
    input  logic       cao_ctrl_drained,
    input  logic       cao_ctrl_failed,         // a CHECK failed before this cycle
    input  logic       cao_ctrl_check_failed,
    input  logic       cao_ctrl_checks_clean,
    output cao_state_e ctrl_cao_state
);

  cao_state_e state_q;
  cao_state_e state_next;
  logic       request_accept;
  kind_e      kind_q;
  status_e    decide_status;
  logic       decide_single;
  status_e    status_q;
  logic       single_q;
  logic       forced_above_q;
  logic       forced_below_q;
  logic       hole_above_q;
  logic       hop_q;
  logic       hop_go;
  logic       list_any;
  logic       move_last;
  logic       trie_cmd_ready;
  logic       read_answer;
  logic       hcn_more;
  logic       member_valid_q;
  logic       issue;
  logic       drained;
  logic       failed_q;
  logic       check_failed;
  logic       checks_clean;

  assign request_accept = cao_ctrl_request;
  assign kind_q = cao_ctrl_kind;
  assign decide_status = cao_ctrl_decide_status;
  assign decide_single = cao_ctrl_decide_single;
  assign status_q = cao_ctrl_status;
  assign single_q = cao_ctrl_single;
  assign forced_above_q = cao_ctrl_forced_above;
  assign forced_below_q = cao_ctrl_forced_below;
  assign hole_above_q = cao_ctrl_hole_above;
  assign hop_q = cao_ctrl_hop;
  assign hop_go = cao_ctrl_hop_go;
  assign list_any = cao_ctrl_list_any;
  assign move_last = cao_ctrl_move_last;
  assign trie_cmd_ready = cao_ctrl_trie_ready;
  assign read_answer = cao_ctrl_trie_answer;
  assign hcn_more = cao_ctrl_hcn_more;
  assign member_valid_q = cao_ctrl_member_valid;
  assign issue = cao_ctrl_issue;
  assign drained = cao_ctrl_drained;
  assign failed_q = cao_ctrl_failed;
  assign check_failed = cao_ctrl_check_failed;
  assign checks_clean = cao_ctrl_checks_clean;

  logic walk_moves_needed;

  assign walk_moves_needed = list_any && (kind_q == KIND_DELETE || hop_q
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
          state_next = cao_ctrl_route_at_edge ? C_LOAD : C_EDGE_CHECK;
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
            state_next = (list_any) ? C_MOVE : C_FINAL;
          end
        end
      end
      C_COMMIT: if (issue) state_next = (list_any) ? C_MOVE : C_DRAIN;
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

  assign ctrl_cao_state = state_q;

endmodule
