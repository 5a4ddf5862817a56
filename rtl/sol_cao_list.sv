// Move list of the route engine: the chain to shift, its issue order and its trie edits.
module sol_cao_list
  import sol_pkg::*;
#(
    parameter int MAX_LIST = V6_ADDR_W + 1,
    localparam int LIST_IDX_W = $clog2(MAX_LIST),
    localparam int LIST_COUNT_W = $clog2(MAX_LIST + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          cao_list_clear,
    input  logic                          cao_list_append,
    input  node_id_t                      cao_list_append_node,
    input  route_pos_t                    cao_list_append_pos,
    input  logic                          cao_list_forward,      // issue from the first entry found
    input  logic                          cao_list_load,         // restart the issue order
    input  logic                          cao_list_step,         // next entry in issue order
    input  logic                          cao_list_load_ahead,   // a load, if the list moves now
    input  route_pos_t                    cao_list_first_dst,
    input  logic                          cao_list_walk_start,
    input  logic                          cao_list_walk_edits,   // the walk takes the list's edits
    input  logic                          trie_list_edit_take,
    output logic       [LIST_COUNT_W-1:0] list_cao_count,
    output node_id_t                      list_cao_last_node,    // deepest node, found last
    output logic       [LIST_COUNT_W-1:0] list_cao_index,
    output route_pos_t                    list_cao_source_pos,   // entry at list_cao_index
    output logic                          list_trie_edit_valid,
    output trie_edit_t                    list_trie_edit
);

  typedef logic [LIST_IDX_W-1:0] list_idx_t;
  typedef logic [LIST_COUNT_W-1:0] list_count_t;

  // STORAGE
  // Entries are kept in the order the walk found them, root first.
  list_count_t                count_q;
  node_id_t    [MAX_LIST-1:0] node_q;
  route_pos_t  [MAX_LIST-1:0] pos_q;
  list_idx_t                  last;
  list_idx_t                  append_index;

  assign last = LIST_IDX_W'(count_q - 1'b1);
  assign append_index = cao_list_clear ? '0 : LIST_IDX_W'(count_q);
  assign list_cao_count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (cao_list_clear) begin
      count_q <= cao_list_append ? list_count_t'(1) : '0;
    end else if (cao_list_append) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cao_list_append) begin
      node_q[append_index] <= cao_list_append_node;
      pos_q[append_index]  <= cao_list_append_pos;
    end
  end

  // READS
  // Every read is an AND-OR mux over the entries. An index past the end
  // reads zero, and no user takes that value.
  function automatic node_id_t node_at(node_id_t [MAX_LIST-1:0] nodes, list_idx_t index);
    node_id_t node;
    node = '0;
    for (int entry = 0; entry < MAX_LIST; entry++) begin
      node = node | (nodes[entry] & {NODE_W{index == LIST_IDX_W'(entry)}});
    end
    return node;
  endfunction

  function automatic route_pos_t pos_at(route_pos_t [MAX_LIST-1:0] positions, list_idx_t index);
    route_pos_t pos;
    pos = '0;
    for (int entry = 0; entry < MAX_LIST; entry++) begin
      pos = pos | (positions[entry] & {ROUTE_POS_W{index == LIST_IDX_W'(entry)}});
    end
    return pos;
  endfunction

  // Read once per walk command, which the trie registers
  assign list_cao_last_node = node_at(node_q, last);

  // ISSUE ORDER
  // The entry after the current one is read a cycle ahead, so the issue
  // sees a register and not the list mux.
  list_count_t index_q;
  route_pos_t  next_pos_q;

  function automatic list_idx_t issue_slot(list_count_t index, logic forward, list_count_t count);
    return forward ? LIST_IDX_W'(index) : LIST_IDX_W'(count - 1'b1 - index);
  endfunction

  assign list_cao_index = index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (cao_list_load || cao_list_step) begin
      index_q <= cao_list_load_ahead ? '0 : index_q + 1'b1;
    end
  end

  // The load comes late from the CHECK answers, so it only enables the
  // registers. The data is picked by the early cao_list_load_ahead, which
  // agrees with the load whenever the list moves.
  route_pos_t load_pos;
  route_pos_t load_next_pos;
  route_pos_t step_next_pos;

  assign load_pos = pos_at(pos_q, issue_slot('0, cao_list_forward, count_q));
  assign load_next_pos = pos_at(pos_q, issue_slot(list_count_t'(1), cao_list_forward, count_q));
  assign step_next_pos = pos_at(
      pos_q, issue_slot(index_q + list_count_t'(2), cao_list_forward, count_q)
  );

  always_ff @(posedge clk) begin
    if (cao_list_load || cao_list_step) begin
      list_cao_source_pos <= cao_list_load_ahead ? load_pos : next_pos_q;
      next_pos_q <= cao_list_load_ahead ? load_next_pos : step_next_pos;
    end
  end

  // EDITS
  // A walk takes the new positions deepest node first, which is the list
  // from its end. Each node takes the old position of the node issued
  // before it, and the first one issued the first destination.
  list_idx_t   edit_index_q;
  list_count_t edit_left_q;
  logic        edit_enable_q;
  route_pos_t  edit_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_enable_q <= 1'b0;
    end else if (cao_list_walk_start) begin
      edit_enable_q <= cao_list_walk_edits;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_index_q <= '0;
      edit_left_q  <= '0;
    end else if (cao_list_walk_start || trie_list_edit_take) begin
      edit_index_q <= cao_list_walk_start ? last : edit_index_q - 1'b1;
      edit_left_q  <= cao_list_walk_start ? count_q : edit_left_q - 1'b1;
    end
  end

  always_comb begin
    if (cao_list_forward) begin
      edit_pos = (edit_index_q == '0) ? cao_list_first_dst : pos_at(pos_q, edit_index_q - 1'b1);
    end else begin
      edit_pos = (edit_index_q == last) ? cao_list_first_dst : pos_at(pos_q, edit_index_q + 1'b1);
    end
  end

  // The head is a register, so after a take it is withheld for a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_trie_edit_valid <= 1'b0;
    end else begin
      list_trie_edit_valid <= edit_enable_q && edit_left_q != '0 && !trie_list_edit_take;
    end
  end

  always_ff @(posedge clk) begin
    list_trie_edit.node <= node_at(node_q, edit_index_q);
    list_trie_edit.pos  <= edit_pos;
  end

endmodule
