// Assertions on the bank map, its move handshake and its stage copies.
module sol_bankmap_chk
  import sol_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            cmd_bankmap_move_valid,
    input logic            bankmap_cmd_move_ready,
    input bank_idx_t       cmd_bankmap_move_bank,
    input logic      [2:0] cmd_bankmap_move_dest,
    input bank_idx_t       cmd_bankmap_move_rank,
    input logic            bankmap_cmd_move_done,
    input seq_t            bankmap_cmd_move_stamp,
    input logic            keybld_bankmap_valid_q4,
    input bank_map_t       bankmap_keybld_map,
    input bank_map_t       bankmap_prio_map_q6,
    input bank_map_t       bankmap_prio_map_q7,
    input bank_map_t       bankmap_cmd_map,
    input bank_map_t       bankmap_csr_map
);

  localparam int COUNT_W = $clog2(NUM_BANKS + 1);
  localparam int DONE_CYCLES = 3;  // accept to done

  logic out_of_reset_q;
  logic move_accept;
  seq_t lookups_seen_q;
  logic stamp_seen_q;
  seq_t stamp_before_q;
  seq_t stamp_step;
  logic move_open_q;
  logic ranks_ok;

  assign move_accept = cmd_bankmap_move_valid && bankmap_cmd_move_ready;

  // The assertions are disabled by this flop rather than by rst_n, so that
  // rst_n is never used as data next to its use as an asynchronous reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Stamp of the last switch since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_seen_q <= 1'b0;
    end else if (bankmap_cmd_move_done) begin
      stamp_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bankmap_cmd_move_done) begin
      stamp_before_q <= bankmap_cmd_move_stamp;
    end
  end

  assign stamp_step = bankmap_cmd_move_stamp - stamp_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookups_seen_q <= SEQ_START;
    end else if (keybld_bankmap_valid_q4) begin
      lookups_seen_q <= lookups_seen_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_open_q <= 1'b0;
    end else if (move_accept) begin
      move_open_q <= 1'b1;
    end else if (bankmap_cmd_move_done) begin
      move_open_q <= 1'b0;
    end
  end

  // RANK ORDER
  // Ranks of one table are 0 to n-1 with no repeat, and a bank outside every
  // table has rank 0.
  always_comb begin
    ranks_ok = 1'b1;
    for (int table_index = 0; table_index < NUM_TABLES; table_index++) begin
      logic [COUNT_W-1:0] owned;
      owned = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bankmap_cmd_map[bank].assigned
            && bankmap_cmd_map[bank].table_id == table_e'(table_index)) begin
          owned = owned + 1'b1;
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bankmap_cmd_map[bank].assigned
            && bankmap_cmd_map[bank].table_id == table_e'(table_index)) begin
          if (COUNT_W'(bankmap_cmd_map[bank].rank) >= owned) begin
            ranks_ok = 1'b0;
          end
          for (int other = bank + 1; other < NUM_BANKS; other++) begin
            if (bankmap_cmd_map[other].assigned
                && bankmap_cmd_map[other].table_id == table_e'(table_index)
                && bankmap_cmd_map[other].rank == bankmap_cmd_map[bank].rank) begin
              ranks_ok = 1'b0;
            end
          end
        end
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!bankmap_cmd_map[bank].assigned && bankmap_cmd_map[bank].rank != '0) begin
        ranks_ok = 1'b0;
      end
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

  // MAP
  a_ranks_dense :
  assert property (ranks_ok);

  // MOVE HANDSHAKE
  a_valid_known :
  assert property (!$isunknown(cmd_bankmap_move_valid));

  a_request_stable :
  assert property (cmd_bankmap_move_valid && !bankmap_cmd_move_ready |=>
      cmd_bankmap_move_valid && $stable(
      {cmd_bankmap_move_bank, cmd_bankmap_move_dest, cmd_bankmap_move_rank}
  ));

  a_dest_legal :
  assert property (cmd_bankmap_move_valid |-> cmd_bankmap_move_dest <= BANK_DEST_NONE);

  a_done_follows :
  assert property (move_accept |-> ##DONE_CYCLES bankmap_cmd_move_done);

  a_done_requested :
  assert property (bankmap_cmd_move_done |-> move_open_q);

  a_done_pulse :
  assert property (bankmap_cmd_move_done |=> !bankmap_cmd_move_done);

  // Ordered by the sign of the difference, as stamps wrap at 2^32
  a_stamp_order :
  assert property (bankmap_cmd_move_done && stamp_seen_q |-> !stamp_step[SEQ_W-1]);

  a_stamp_count :
  assert property (bankmap_cmd_move_done |-> bankmap_cmd_move_stamp == lookups_seen_q);

  a_map_only_at_done :
  assert property (!$stable(bankmap_cmd_map) |-> bankmap_cmd_move_done);

  // STAGE COPIES
  a_copies_equal :
  assert property (bankmap_keybld_map == bankmap_cmd_map && bankmap_csr_map == bankmap_cmd_map);

  a_copy_q6 :
  assert property (##2 bankmap_prio_map_q6 == $past(bankmap_keybld_map, 2));

  a_copy_q7 :
  assert property (##3 bankmap_prio_map_q7 == $past(bankmap_keybld_map, 3));

endmodule

bind sol_bankmap sol_bankmap_chk u_bankmap_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cmd_bankmap_move_valid (cmd_bankmap_move_valid),
    .bankmap_cmd_move_ready (bankmap_cmd_move_ready),
    .cmd_bankmap_move_bank  (cmd_bankmap_move_bank),
    .cmd_bankmap_move_dest  (cmd_bankmap_move_dest),
    .cmd_bankmap_move_rank  (cmd_bankmap_move_rank),
    .bankmap_cmd_move_done  (bankmap_cmd_move_done),
    .bankmap_cmd_move_stamp (bankmap_cmd_move_stamp),
    .keybld_bankmap_valid_q4(keybld_bankmap_valid_q4),
    .bankmap_keybld_map     (bankmap_keybld_map),
    .bankmap_prio_map_q6    (bankmap_prio_map_q6),
    .bankmap_prio_map_q7    (bankmap_prio_map_q7),
    .bankmap_cmd_map        (bankmap_cmd_map),
    .bankmap_csr_map        (bankmap_csr_map)
);
