// Assertions of the ACL engine on its bounds, operations and slots.
module sol_plo_chk
  import sol_pkg::*;
#(
    parameter  int POSITION_W = 12,
    localparam int NUM_BOUNDS = NUM_CLASSES + 2
) (
    // verilator lint_off UNUSEDSIGNAL
    // Whole port structs are bound, and only some fields are checked.
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 cmd_plo_req_valid,
    input logic                                                 plo_cmd_req_ready,
    input engine_cmd_t                                          cmd_plo_req,
    input logic                                                 plo_cmd_done,
    input engine_result_t                                       plo_cmd_result,
    input logic                                                 plo_cmd_result_stamped,
    input logic                                                 plo_cmd_op_valid,
    input logic                                                 cmd_plo_op_ready,
    input slot_op_t                                             plo_cmd_op,
    input logic                                                 cmd_plo_resp_valid,
    input slot_resp_t                                           cmd_plo_resp,
    input bank_map_t                                            bankmap_plo_map,
    input logic           [1:0]                                 cmd_plo_table_reset,
    input logic           [1:0]                                 plo_cmd_table_used,
    input logic           [1:0][NUM_BOUNDS-1:0][POSITION_W-1:0] bound_q,
    input logic           [1:0][POSITION_W-1:0]                 live_count_q,
    input logic                                                 map_read_en,
    input logic                                                 map_write_en
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int POOL_START = NUM_CLASSES / 2;
  localparam int POOL_END = POOL_START + 1;
  localparam logic [MOVE_CNT_W-1:0] MAX_INSERT_MOVES = MOVE_CNT_W'(NUM_CLASSES / 2 - 1);
  localparam logic [MOVE_CNT_W-1:0] MAX_DELETE_MOVES = MOVE_CNT_W'(NUM_CLASSES / 2);
  localparam int MAX_IN_FLIGHT = 8;

  logic out_of_reset_q;
  logic request_accept;
  logic op_accept;
  logic request_open_q;
  logic [3:0] ops_open_q;  // accepted and not yet answered
  logic [3:0] checks_open_q;
  logic op_held_q;  // the operation on the port was there and waiting a cycle ago
  logic op_is_write;
  logic op_seen_q;
  logic check_failed_q;
  opcode_e request_opcode_q;
  table_e request_table_q;
  logic move_seen_q;
  slot_t last_move_src_q;
  slot_t last_move_dst_q;
  table_e op_table;
  logic op_has_src;
  logic op_has_dst;
  logic bounds_ordered;
  logic counts_match;
  logic slots_in_table;

  assign request_accept = cmd_plo_req_valid && plo_cmd_req_ready;
  assign op_accept = plo_cmd_op_valid && cmd_plo_op_ready;
  assign op_is_write = plo_cmd_op.op inside {SOP_WRITE, SOP_MOVE, SOP_INVALIDATE};

  // The assertions are disabled by this flop rather than by rst_n, so that
  // rst_n is never used as data next to its use as an asynchronous reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // OUTSTANDING WORK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_open_q <= 1'b0;
      ops_open_q <= '0;
      checks_open_q <= '0;
      op_held_q <= 1'b0;
      op_seen_q <= 1'b0;
      check_failed_q <= 1'b0;
      move_seen_q <= 1'b0;
      request_opcode_q <= OP_ACL_INSERT;
      request_table_q <= TBL_A4;
      last_move_src_q <= '0;
      last_move_dst_q <= '0;
    end else begin
      if (request_accept) begin
        request_open_q <= 1'b1;
        request_opcode_q <= cmd_plo_req.opcode;
        request_table_q <= cmd_plo_req.table_id;
        op_seen_q <= 1'b0;
        check_failed_q <= 1'b0;
        move_seen_q <= 1'b0;
      end else if (plo_cmd_done) begin
        request_open_q <= 1'b0;
      end
      // Answers come in issue order and every CHECK goes before any write,
      // so an answer while CHECKs are open is a CHECK's.
      ops_open_q <= ops_open_q + 4'(op_accept) - 4'(cmd_plo_resp_valid);
      checks_open_q <= checks_open_q + 4'(op_accept && plo_cmd_op.op == SOP_CHECK)
          - 4'(cmd_plo_resp_valid && checks_open_q != '0);
      op_held_q <= plo_cmd_op_valid && !cmd_plo_op_ready;
      if (cmd_plo_resp_valid && checks_open_q != '0 && cmd_plo_resp.status == SOP_SHADOW_ERR) begin
        check_failed_q <= 1'b1;
      end
      if (op_accept) begin
        op_seen_q <= 1'b1;
        if (plo_cmd_op.op == SOP_MOVE) begin
          move_seen_q <= 1'b1;
          last_move_src_q <= plo_cmd_op.src;
          last_move_dst_q <= plo_cmd_op.dst;
        end
      end
    end
  end

  // TABLE STATE
  always_comb begin
    bounds_ordered = 1'b1;
    counts_match   = 1'b1;
    for (int index = 0; index < 2; index++) begin
      if (bound_q[index][0] != '0) begin
        bounds_ordered = 1'b0;
      end
      for (int bound = 0; bound < NUM_BOUNDS - 1; bound++) begin
        if (bound_q[index][bound] > bound_q[index][bound+1]) begin
          bounds_ordered = 1'b0;
        end
      end
      if (live_count_q[index] != bound_q[index][POOL_START] + bound_q[index][NUM_BOUNDS-1]
          - bound_q[index][POOL_END]) begin
        counts_match = 1'b0;
      end
    end
  end

  // SLOT RANGE
  assign op_table = (plo_cmd_op.width_log2 == 2'd2) ? TBL_A6 : TBL_A4;
  assign op_has_src = plo_cmd_op.op inside {SOP_CHECK, SOP_MOVE};
  assign op_has_dst = plo_cmd_op.op inside {SOP_WRITE, SOP_MOVE, SOP_INVALIDATE,
      SOP_HIT_QUERY, SOP_CHECK};

  always_comb begin
    slots_in_table = 1'b1;
    if (op_has_dst && !(bankmap_plo_map[plo_cmd_op.dst.bank].assigned
        && bankmap_plo_map[plo_cmd_op.dst.bank].table_id == op_table)) begin
      slots_in_table = 1'b0;
    end
    if (op_has_src && !(bankmap_plo_map[plo_cmd_op.src.bank].assigned
        && bankmap_plo_map[plo_cmd_op.src.bank].table_id == op_table)) begin
      slots_in_table = 1'b0;
    end
    if (plo_cmd_op.retire_moved && !(bankmap_plo_map[plo_cmd_op.moved_to.bank].assigned
        && bankmap_plo_map[plo_cmd_op.moved_to.bank].table_id == op_table)) begin
      slots_in_table = 1'b0;
    end
  end

  // Set at the first clock edge; a checker variable, so a start value is fine
  bit ticked_q;
  initial ticked_q = 1'b0;
  always @(posedge clk) ticked_q <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  // A design that starts from random values has not applied its reset
  // before the first clock edge
  default disable iff (!out_of_reset_q || !ticked_q);

  // BOUNDS
  a_bounds_ordered :
  assert property (bounds_ordered);

  a_live_count :
  assert property (counts_match);

  a_used :
  assert property (plo_cmd_table_used[0] == (live_count_q[0] != '0)
      && plo_cmd_table_used[1] == (live_count_q[1] != '0));

  // REQUESTS
  a_handshake_known :
  assert property (!$isunknown(
      {
        cmd_plo_req_valid,
        plo_cmd_req_ready,
        plo_cmd_done,
        plo_cmd_op_valid,
        cmd_plo_op_ready,
        cmd_plo_resp_valid
      }
  ));

  // Ready rises with done, so a request can follow in the done cycle.
  a_ready_idle :
  assert property (plo_cmd_req_ready |-> !request_open_q || plo_cmd_done);

  a_done_requested :
  assert property (plo_cmd_done |-> request_open_q);

  a_done_pulse :
  assert property (plo_cmd_done |=> !plo_cmd_done);

  a_reset_idle :
  assert property (cmd_plo_table_reset != '0 |-> !request_open_q);

  a_result_stamped :
  assert property (plo_cmd_done |-> plo_cmd_result_stamped == op_seen_q);

  a_result_known :
  assert property (plo_cmd_done |-> !$isunknown({plo_cmd_result, plo_cmd_result_stamped}));

  a_move_bound :
  assert property (plo_cmd_done |-> plo_cmd_result.moves <= ((request_opcode_q == OP_ACL_INSERT)
      ? MAX_INSERT_MOVES : MAX_DELETE_MOVES));

  // SLOT OPERATIONS
  a_op_in_request :
  assert property (plo_cmd_op_valid |-> request_open_q);

  a_ops_bound :
  assert property (ops_open_q <= 4'(MAX_IN_FLIGHT));

  a_op_stable :
  assert property (plo_cmd_op_valid && !cmd_plo_op_ready |=> plo_cmd_op_valid && $stable(
      plo_cmd_op
  ));

  a_resp_expected :
  assert property (cmd_plo_resp_valid |-> ops_open_q != '0);

  // A CHECK already on the port when another one fails may still go.
  a_op_after_failure :
  assert property (plo_cmd_op_valid && !op_held_q |-> !check_failed_q);

  a_write_after_checks :
  assert property (op_accept && op_is_write |-> checks_open_q == '0 && !check_failed_q);

  a_done_answered :
  assert property (plo_cmd_done |-> ops_open_q == '0 && !plo_cmd_op_valid);

  a_op_known :
  assert property (plo_cmd_op_valid |-> !$isunknown(plo_cmd_op));

  a_op_width :
  assert property (plo_cmd_op_valid |-> plo_cmd_op.width_log2 == table_width_log2(
      request_table_q
  ) && request_table_q inside {TBL_A4, TBL_A6});

  a_op_in_table :
  assert property (plo_cmd_op_valid |-> slots_in_table);

  a_write_valid :
  assert property (plo_cmd_op_valid && plo_cmd_op.op == SOP_WRITE |->
      plo_cmd_op.valid == ((request_table_q == TBL_A6) ? 4'b1111 : 4'b0011));

  // A retiring operation overwrites the source of the last move and names
  // the place that source was copied to.
  a_retire_chain :
  assert property (plo_cmd_op_valid && plo_cmd_op.retire_moved |->
      move_seen_q && plo_cmd_op.dst == last_move_src_q && plo_cmd_op.moved_to == last_move_dst_q);

  // RULE MAP
  a_map_port :
  assert property (!(map_read_en && map_write_en));

endmodule

bind sol_plo sol_plo_chk #(
    .POSITION_W(POSITION_W)
) u_plo_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cmd_plo_req_valid     (cmd_plo_req_valid),
    .plo_cmd_req_ready     (plo_cmd_req_ready),
    .cmd_plo_req           (cmd_plo_req),
    .plo_cmd_done          (plo_cmd_done),
    .plo_cmd_result        (plo_cmd_result),
    .plo_cmd_result_stamped(plo_cmd_result_stamped),
    .plo_cmd_op_valid      (plo_cmd_op_valid),
    .cmd_plo_op_ready      (cmd_plo_op_ready),
    .plo_cmd_op            (plo_cmd_op),
    .cmd_plo_resp_valid    (cmd_plo_resp_valid),
    .cmd_plo_resp          (cmd_plo_resp),
    .bankmap_plo_map       (bankmap_plo_map),
    .cmd_plo_table_reset   (cmd_plo_table_reset),
    .plo_cmd_table_used    (plo_cmd_table_used),
    .bound_q               (bound_q),
    .live_count_q          (live_count_q),
    .map_read_en           (map_read_en),
    .map_write_en          (map_write_en)
);
