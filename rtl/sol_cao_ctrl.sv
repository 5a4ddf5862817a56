// Controller state of the route engine.
module sol_cao_ctrl
  import sol_pkg::*;
  import sol_cao_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         cao_ctrl_accept,         // request taken
    // verilator lint_off UNUSEDSIGNAL
    // The key and the positions are for the trie commands.
    input  cao_request_t cao_ctrl_request,
    // verilator lint_on UNUSEDSIGNAL
    input  status_e      cao_ctrl_decide_status,
    input  logic         cao_ctrl_decide_single,
    input  logic         cao_ctrl_route_at_edge,  // a deleted route sits at the pool edge
    input  logic         cao_ctrl_hop_go,
    input  logic         cao_ctrl_list_any,       // the move list holds a node
    input  logic         cao_ctrl_move_last,
    input  logic         cao_ctrl_trie_ready,
    input  logic         cao_ctrl_trie_answer,
    input  logic         cao_ctrl_hcn_more,
    input  logic         cao_ctrl_member_valid,
    input  logic         cao_ctrl_issue,
    input  logic         cao_ctrl_drained,
    input  logic         cao_ctrl_failed,         // a CHECK failed before this cycle
    input  logic         cao_ctrl_check_failed,
    input  logic         cao_ctrl_checks_clean,
    output cao_state_e   ctrl_cao_state
);

  cao_state_e state_q;
  cao_state_e state_next;

  logic walk_moves_needed;

  assign walk_moves_needed = cao_ctrl_list_any && (cao_ctrl_request.kind == KIND_DELETE
      || cao_ctrl_request.hop || cao_ctrl_request.forced_below && !cao_ctrl_request.forced_above);

  always_comb begin
    state_next = state_q;
    case (state_q)
      C_IDLE: if (cao_ctrl_accept) state_next = C_START;
      C_START: state_next = C_DESCEND;
      C_DESCEND: if (cao_ctrl_trie_ready) state_next = C_DESCEND_WAIT;
      C_DESCEND_WAIT: if (cao_ctrl_trie_answer) state_next = C_DECIDE;
      C_DECIDE: begin
        if (cao_ctrl_decide_status != ST_OK) begin
          state_next = C_FINISH;
        end else if (cao_ctrl_decide_single) begin
          state_next = C_SINGLE;
        end else if (cao_ctrl_request.kind == KIND_DELETE) begin
          state_next = cao_ctrl_route_at_edge ? C_LOAD : C_EDGE_CHECK;
        end else if (cao_ctrl_request.forced_below && !cao_ctrl_request.forced_above) begin
          state_next = C_HCN_READ;
        end else begin
          state_next = C_WT_READ;
        end
      end
      C_HCN_READ: if (cao_ctrl_trie_ready) state_next = C_HCN_WAIT;
      C_HCN_WAIT: begin
        if (cao_ctrl_trie_answer) begin
          if (cao_ctrl_hcn_more) begin
            state_next = C_HCN_READ;
          end else begin
            state_next = (cao_ctrl_request.kind == KIND_DELETE) ? C_LOAD : C_WT_READ;
          end
        end
      end
      C_WT_READ: begin
        if (!cao_ctrl_member_valid) begin
          state_next = C_SIDE;
        end else if (cao_ctrl_trie_ready) begin
          state_next = C_WT_WAIT;
        end
      end
      C_WT_WAIT: if (cao_ctrl_trie_answer) state_next = C_WT_READ;
      C_SIDE: state_next = C_LOAD;
      C_EDGE_CHECK: if (cao_ctrl_issue) state_next = C_EDGE_WAIT;
      C_EDGE_WAIT: begin
        if (cao_ctrl_drained) begin
          state_next = (cao_ctrl_failed || cao_ctrl_check_failed) ? C_FINISH : C_RIPPLE;
        end
      end
      C_RIPPLE: state_next = cao_ctrl_request.hole_above ? C_HCN_READ : C_RIPPLE_DESCEND;
      C_RIPPLE_DESCEND: if (cao_ctrl_trie_ready) state_next = C_RIPPLE_WAIT;
      C_RIPPLE_WAIT: if (cao_ctrl_trie_answer) state_next = C_LOAD;
      C_LOAD: state_next = C_CHECK;
      C_CHECK: begin
        if (cao_ctrl_failed || cao_ctrl_check_failed) begin
          state_next = C_DRAIN;
        end else if (cao_ctrl_checks_clean) begin
          if (cao_ctrl_request.kind == KIND_DELETE && !cao_ctrl_request.hop) begin
            state_next = C_COMMIT;
          end else begin
            state_next = (cao_ctrl_list_any) ? C_MOVE : C_FINAL;
          end
        end
      end
      C_COMMIT: if (cao_ctrl_issue) state_next = (cao_ctrl_list_any) ? C_MOVE : C_DRAIN;
      C_MOVE: if (cao_ctrl_issue && cao_ctrl_move_last) state_next = C_FINAL;
      C_FINAL, C_SINGLE: if (cao_ctrl_issue) state_next = C_DRAIN;
      C_DRAIN: begin
        if (cao_ctrl_drained) begin
          state_next = (cao_ctrl_request.single || cao_ctrl_failed) ? C_FINISH : C_POOL;
        end
      end
      C_POOL: begin
        if (cao_ctrl_request.kind == KIND_DELETE && !cao_ctrl_request.hop) begin
          state_next = C_WALK_ROUTE;
        end else begin
          state_next = C_FINISH;
        end
      end
      C_FINISH: begin
        if (cao_ctrl_request.status != ST_OK || cao_ctrl_request.single
            || (cao_ctrl_request.hop && cao_ctrl_failed)) begin
          state_next = C_IDLE;
        end else if (cao_ctrl_request.hop) begin
          state_next = C_WALK_MOVES;
        end else if (cao_ctrl_request.kind == KIND_INSERT) begin
          state_next = C_WALK_ROUTE;
        end else begin
          state_next = C_IDLE;
        end
      end
      C_WALK_ROUTE: if (cao_ctrl_trie_ready) state_next = C_WALK_ROUTE_WAIT;
      C_WALK_ROUTE_WAIT: begin
        if (cao_ctrl_trie_answer) begin
          if (walk_moves_needed) begin
            state_next = C_WALK_MOVES;
          end else begin
            state_next = (cao_ctrl_request.kind == KIND_DELETE) ? C_RESTORE : C_IDLE;
          end
        end
      end
      C_WALK_MOVES: if (cao_ctrl_trie_ready) state_next = C_WALK_MOVES_WAIT;
      C_WALK_MOVES_WAIT: begin
        if (cao_ctrl_trie_answer) begin
          state_next = (cao_ctrl_request.kind == KIND_DELETE && !cao_ctrl_request.hop)
              ? C_RESTORE : C_IDLE;
        end
      end
      C_RESTORE: if (cao_ctrl_trie_ready) state_next = C_RESTORE_WAIT;
      C_RESTORE_WAIT: if (cao_ctrl_trie_answer) state_next = C_RESTORE_READ;
      C_RESTORE_READ: begin
        if (!cao_ctrl_member_valid) begin
          state_next = C_HOP;
        end else if (cao_ctrl_trie_ready) begin
          state_next = C_RESTORE_READ_WAIT;
        end
      end
      C_RESTORE_READ_WAIT: if (cao_ctrl_trie_answer) state_next = C_RESTORE_READ;
      C_HOP: state_next = cao_ctrl_hop_go ? C_LOAD : C_FINISH;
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
