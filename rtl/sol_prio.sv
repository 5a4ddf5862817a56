// Per-bank encoders and the table-order merge of the route and ACL winners.
module sol_prio
  import sol_pkg::*;
(
    input  logic                                     clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checker samples rst_n in its disable iff clauses.
    input  logic                                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic      [NUM_BANKS-1:0][BANK_ROWS-1:0] bank_prio_match_q6,
    input  bank_map_t                                bankmap_prio_map_q6,
    input  bank_map_t                                bankmap_prio_map_q7,
    output winner_t                                  prio_adram_route_win_q8,
    output winner_t                                  prio_adram_acl_win_q8
);
  localparam int KIND_ROUTE = 0;
  localparam int KIND_ACL = 1;
  localparam int NUM_KINDS = 2;
  localparam int NODES = 2 * NUM_BANKS - 1;

  if ((NUM_BANKS & (NUM_BANKS - 1)) != 0) begin : gen_banks_check
    $error("NUM_BANKS must be a power of two");
  end

  // PER-BANK ENCODERS
  logic [NUM_BANKS-1:0] encoder_merge_hit_q7;
  row_idx_t encoder_merge_row_q7[NUM_BANKS];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    sol_prio_bank #(
        .BANK_ROWS(BANK_ROWS)
    ) u_prio_bank (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .bank_prio_match_q6      (bank_prio_match_q6[bank]),
        .bankmap_prio_assigned_q6(bankmap_prio_map_q6[bank].assigned),
        .bankmap_prio_table_q6   (bankmap_prio_map_q6[bank].table_id),
        .encoder_merge_hit_q7    (encoder_merge_hit_q7[bank]),
        .encoder_merge_row_q7    (encoder_merge_row_q7[bank])
    );
  end

  // MERGE IN TABLE ORDER
  // The winner of each kind is the hit bank of lowest rank among that kind's
  // banks. Ties pick the lower bank, and they arise only between the two
  // tables of one kind, which are never searched by the same lookup.
  logic [NUM_KINDS-1:0] merge_hit_q8;
  slot_t merge_slot_q8[NUM_KINDS];

  for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : gen_kind
    logic [NODES-1:0] node_hit;
    // verilator lint_off UNUSEDSIGNAL
    // A single-bank build compares no ranks.
    bank_idx_t node_rank[NODES];
    // verilator lint_on UNUSEDSIGNAL
    slot_t node_slot[NODES];

    // Heap order as in the bank encoder, banks as leaves
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_leaf
      bank_map_entry_t entry;
      logic acl_table;

      assign entry = bankmap_prio_map_q7[bank];
      assign acl_table = (entry.table_id == TBL_A4) || (entry.table_id == TBL_A6);
      assign node_hit[NUM_BANKS-1+bank] = encoder_merge_hit_q7[bank] && entry.assigned
          && (acl_table == (kind == KIND_ACL));
      assign node_rank[NUM_BANKS-1+bank] = entry.rank;
      assign node_slot[NUM_BANKS-1+bank] = '{
              bank: bank_idx_t'(bank),
              row: encoder_merge_row_q7[bank]
          };
    end

    for (genvar node = 0; node < NUM_BANKS - 1; node++) begin : gen_node
      logic take_left;

      assign take_left = node_hit[2*node+1]
          && (!node_hit[2*node+2] || node_rank[2*node+1] <= node_rank[2*node+2]);
      assign node_hit[node] = node_hit[2*node+1] || node_hit[2*node+2];
      assign node_rank[node] = take_left ? node_rank[2*node+1] : node_rank[2*node+2];
      assign node_slot[node] = take_left ? node_slot[2*node+1] : node_slot[2*node+2];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        merge_hit_q8[kind] <= 1'b0;
      end else begin
        merge_hit_q8[kind] <= node_hit[0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        merge_slot_q8[kind] <= '0;
      end else if (node_hit[0]) begin
        merge_slot_q8[kind] <= node_slot[0];
      end
    end
  end

  assign prio_adram_route_win_q8.hit = merge_hit_q8[KIND_ROUTE];
  assign prio_adram_route_win_q8.slot = merge_slot_q8[KIND_ROUTE];
  assign prio_adram_acl_win_q8.hit = merge_hit_q8[KIND_ACL];
  assign prio_adram_acl_win_q8.slot = merge_slot_q8[KIND_ACL];

endmodule
