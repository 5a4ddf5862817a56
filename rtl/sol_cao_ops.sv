// Slot operation port of the route engine: positions to slots, and the answers in flight.
module sol_cao_ops
  import sol_pkg::*;
#(
    localparam int FLAT_W = BANK_W + ROW_IDX_W
) (
    input logic clk,
    input logic rst_n,
    input logic cao_ops_start,  // a new command
    input logic cao_ops_hop_start,  // the restore hop's CHECK follows
    input logic cao_ops_hop,
    input logic cao_ops_query,
    input logic cao_ops_table_r6,
    input bank_map_t bankmap_cao_map,
    input logic cao_ops_issue,
    input slot_op_e cao_ops_kind,
    input logic [FLAT_W-1:0] cao_ops_src_pos,
    input logic [FLAT_W-1:0] cao_ops_dst_pos,
    input logic [FLAT_W-1:0] cao_ops_moved_pos,
    input logic cao_ops_retire,
    input logic [MAX_GROUP-1:0] cao_ops_valid_rows,
    input logic cao_ops_hit_clear,
    input logic cao_ops_check,
    input logic cao_ops_edge_owner,  // the CHECK of the pool edge
    input logic cao_ops_commit,
    input logic [1:0] cao_ops_width_log2,
    input logic [MAX_GROUP-1:0][ROW_W-1:0] cao_ops_x,
    input logic [MAX_GROUP-1:0][ROW_W-1:0] cao_ops_y,
    input ad_t cao_ops_ad,
    input node_id_t cao_ops_owner,
    output logic ops_cao_room,
    output logic ops_cao_drained,
    output logic ops_cao_check_failed,  // a CHECK answers uncorrectable now
    output logic ops_cao_failed,
    output node_id_t ops_cao_edge_owner,
    output logic ops_cao_any,
    output logic ops_cao_hit,
    output seq_t ops_cao_commit_seq,
    output slot_t ops_cao_err_slot,
    output logic cao_cmd_op_valid,
    input logic cmd_cao_op_ready,
    output slot_op_t cao_cmd_op,
    input logic cmd_cao_resp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The moved bit of an answer is for the command unit.
    input slot_resp_t cmd_cao_resp
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int MAX_IN_FLIGHT = 8;  // operations issued and not yet answered
  localparam int IN_FLIGHT_W = $clog2(MAX_IN_FLIGHT + 1);

  typedef struct packed {
    logic check;
    logic edge_owner;
    logic commit;
  } op_tag_t;

  // Rank and row are fields of the position shifted by the entry width,
  // because E * w is the bank size.
  function automatic slot_t position_slot(logic [FLAT_W-1:0] position, logic table_r6,
                                          bank_map_t map);
    table_e table_id;
    logic [FLAT_W-1:0] flat;
    bank_idx_t rank;
    slot_t slot;
    table_id = table_r6 ? TBL_R6 : TBL_R4;
    flat = position << table_width_log2(table_id);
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

  // OPERATION REGISTER
  // Operations go out back to back, each as soon as the writer takes the one
  // before. A tag per operation in flight says what its answer carries, and
  // the writer answers in issue order.
  logic                       op_valid_q;
  slot_op_t                   op_q;
  slot_op_t                   issue_op;
  op_tag_t                    issue_tag;
  op_tag_t                    resp_tag;
  logic                       op_accept;
  logic                       tag_room;
  logic                       tag_valid;
  logic     [IN_FLIGHT_W-1:0] in_flight;
  logic                       resp_fire;

  assign op_accept = op_valid_q && cmd_cao_op_ready;
  assign ops_cao_room = (!op_valid_q || op_accept) && tag_room;

  always_comb begin
    issue_op = '0;
    issue_op.op = cao_ops_kind;
    issue_op.dst = position_slot(cao_ops_dst_pos, cao_ops_table_r6, bankmap_cao_map);
    if (cao_ops_kind inside {SOP_CHECK, SOP_MOVE}) begin
      issue_op.src = position_slot(cao_ops_src_pos, cao_ops_table_r6, bankmap_cao_map);
    end
    if (cao_ops_retire) begin
      issue_op.retire_moved = 1'b1;
      issue_op.moved_to = position_slot(cao_ops_moved_pos, cao_ops_table_r6, bankmap_cao_map);
    end
    issue_op.valid = cao_ops_valid_rows;
    issue_op.hit_clear = cao_ops_hit_clear;
  end

  assign issue_tag.check = cao_ops_check;
  assign issue_tag.edge_owner = cao_ops_edge_owner;
  assign issue_tag.commit = cao_ops_commit;

  sol_fifo #(
      .DEPTH(MAX_IN_FLIGHT),
      .WIDTH($bits(op_tag_t))
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cao_ops_issue),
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
    end else if (cao_ops_issue) begin
      op_valid_q <= 1'b1;
    end else if (op_accept) begin
      op_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= '0;
    end else if (cao_ops_issue) begin
      op_q <= issue_op;
    end
  end

  always_comb begin
    cao_cmd_op = op_q;
    cao_cmd_op.width_log2 = cao_ops_width_log2;
    cao_cmd_op.x = cao_ops_x;
    cao_cmd_op.y = cao_ops_y;
    cao_cmd_op.ad = cao_ops_ad;
    cao_cmd_op.owner = OWNER_W'(cao_ops_owner);
  end

  assign cao_cmd_op_valid = op_valid_q;

  // ANSWERS
  assign ops_cao_err_slot = cmd_cao_resp.err_slot;
  assign resp_fire = cmd_cao_resp_valid && tag_valid;
  assign ops_cao_drained = in_flight == '0 || (in_flight == IN_FLIGHT_W'(1) && resp_fire);
  assign ops_cao_check_failed = resp_fire && resp_tag.check
      && cmd_cao_resp.status == SOP_SHADOW_ERR && !ops_cao_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_cao_failed <= 1'b0;
    end else if (cao_ops_start || cao_ops_hop_start) begin
      ops_cao_failed <= 1'b0;
    end else if (ops_cao_check_failed) begin
      ops_cao_failed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_fire && resp_tag.edge_owner) begin
      ops_cao_edge_owner <= NODE_W'(cmd_cao_resp.owner);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_cao_any <= 1'b0;
      ops_cao_hit <= 1'b0;
    end else if (cao_ops_start) begin
      ops_cao_any <= 1'b0;
      ops_cao_hit <= 1'b0;
    end else begin
      if (cao_ops_issue) begin
        ops_cao_any <= 1'b1;
      end
      if (resp_fire && resp_tag.commit) begin
        ops_cao_hit <= cmd_cao_resp.hit && cao_ops_query;
      end
    end
  end

  // A failed CHECK before the commit stamps the command, the hop's does not.
  always_ff @(posedge clk) begin
    if ((resp_fire && resp_tag.commit) || (ops_cao_check_failed && !cao_ops_hop)) begin
      ops_cao_commit_seq <= cmd_cao_resp.stamp;
    end
  end

endmodule
