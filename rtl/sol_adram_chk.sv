// Assertions of sol_adram.
// Checkers sample rst_n in disable iff, which the flops use asynchronously.
// verilator lint_off SYNCASYNCNET
module sol_adram_chk
  import sol_pkg::*;
#(
    parameter int QUEUE_PLACES = 4
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input winner_t                                   prio_adram_route_win_q8,
    input winner_t                                   prio_adram_acl_win_q8,
    input logic                                      write_en,
    input logic                                      adram_result_route_err_q10,
    input logic                                      adram_result_acl_err_q10,
    input logic    [             1:0]                adram_csr_corrected_q10,
    input logic    [             1:0]                adram_csr_uncorrectable_q10,
    input slot_t                                     adram_csr_err_slot_q10,
    input logic                                      adram_writer_refresh_valid,
    input logic                                      adram_writer_refresh_ready,
    input slot_t                                     adram_writer_refresh_slot,
    input logic    [             1:0]                adram_csr_refresh_drop,
    input logic    [   NUM_BANKS-1:0]                ram_rd_en,
    input logic    [             1:0][AD_WORD_W-1:0] fixed_word,
    input logic    [             1:0]                double_error,
    input logic    [             1:0]                refresh_request,
    input slot_t   [             1:0]                fail_slot_q10,
    input logic    [QUEUE_PLACES-1:0]                place_valid_q,
    input slot_t   [QUEUE_PLACES-1:0]                place_slot_q
);

  localparam int QUEUE_PTR_W = $clog2(QUEUE_PLACES);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_PLACES + 1);

  logic [1:0] hit_q8;
  logic [1:0] hit_q9;
  logic [1:0] hit_q10;
  logic [1:0] error_q10;
  logic [1:0] result_error_q10;
  logic [1:0] poisoned_q9;
  logic [1:0] poisoned_q10;
  logic refresh_stall;

  assign hit_q8 = {prio_adram_acl_win_q8.hit, prio_adram_route_win_q8.hit};
  assign error_q10 = adram_csr_corrected_q10 | adram_csr_uncorrectable_q10;
  assign result_error_q10 = {adram_result_acl_err_q10, adram_result_route_err_q10};
  assign refresh_stall = adram_writer_refresh_valid && !adram_writer_refresh_ready;

  // Winner's word poisoned after correction
  for (genvar side = 0; side < 2; side++) begin : g_poisoned
    assign poisoned_q9[side] = hit_q9[side] && fixed_word[side][AD_W] && !double_error[side];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q9 <= '0;
      hit_q10 <= '0;
      poisoned_q10 <= '0;
    end else begin
      hit_q9 <= hit_q8;
      hit_q10 <= hit_q9;
      poisoned_q10 <= poisoned_q9;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // INPUTS
  a_winners_apart :
  assert property (&hit_q8 |-> prio_adram_route_win_q8.slot.bank != prio_adram_acl_win_q8.slot.bank);

  a_inputs_known :
  assert property (!$isunknown({hit_q8, write_en}));

  // READ ENABLES
  a_reads_per_winner :
  assert property ($countones(ram_rd_en) == $countones(hit_q8));

  // ERROR FLAGS
  a_flags_known :
  assert property (!$isunknown({error_q10, adram_csr_refresh_drop}));

  a_one_error_kind :
  assert property ((adram_csr_corrected_q10 & adram_csr_uncorrectable_q10) == '0);

  a_error_needs_hit :
  assert property ((error_q10 & ~hit_q10) == '0);

  a_result_error :
  assert property (result_error_q10 == (adram_csr_uncorrectable_q10 | poisoned_q10));

  a_error_slot_hold :
  assert property (error_q10 == '0 |-> $stable(adram_csr_err_slot_q10));

  // POISONED WORDS
  a_poison_no_count :
  assert property ((poisoned_q10 & error_q10) == '0);

  a_poison_no_request :
  assert property ((poisoned_q10 & refresh_request) == '0);

  // REFRESH HANDSHAKE
  a_refresh_known :
  assert property (!$isunknown(adram_writer_refresh_valid));

  a_refresh_slot_known :
  assert property (adram_writer_refresh_valid |-> !$isunknown(adram_writer_refresh_slot));

  a_refresh_hold_valid :
  assert property (refresh_stall |=> adram_writer_refresh_valid);

  a_refresh_hold_slot :
  assert property (refresh_stall |=> $stable(adram_writer_refresh_slot));

  // OWN REFRESH QUEUE
  // A ring of the requests in the order the rules give, kept apart from the
  // shifting places of the design.
  slot_t [QUEUE_PLACES-1:0] own_slot_q;
  logic [QUEUE_PTR_W-1:0] own_head_q;
  logic [QUEUE_COUNT_W-1:0] own_count_q;
  logic [QUEUE_PLACES-1:0][QUEUE_PTR_W-1:0] own_index;
  logic [QUEUE_PLACES-1:0] own_waiting;
  logic [1:0][QUEUE_PLACES-1:0] own_same_slot;
  logic [1:0] own_request;
  logic [1:0] own_new;
  logic [1:0] own_take;
  logic [1:0] own_drop_count;
  logic own_pop;
  logic [QUEUE_PTR_W-1:0] own_tail;
  logic [QUEUE_PTR_W-1:0] own_tail_acl;

  assign own_request = error_q10;

  for (genvar place = 0; place < QUEUE_PLACES; place++) begin : g_own_place
    assign own_index[place]   = own_head_q + QUEUE_PTR_W'(place);
    assign own_waiting[place] = own_count_q > QUEUE_COUNT_W'(place);
    for (genvar side = 0; side < 2; side++) begin : g_own_side
      assign own_same_slot[side][place] = own_waiting[place]
          && own_slot_q[own_index[place]] == fail_slot_q10[side];
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_own_request
    assign own_new[side] = own_request[side] && own_same_slot[side] == '0;
  end

  assign own_take[0] = own_new[0] && own_count_q < QUEUE_COUNT_W'(QUEUE_PLACES);
  assign own_take[1] = own_new[1]
      && own_count_q + QUEUE_COUNT_W'(own_take[0]) < QUEUE_COUNT_W'(QUEUE_PLACES);
  assign own_drop_count = 2'(own_new[0] && !own_take[0]) + 2'(own_new[1] && !own_take[1]);
  assign own_pop = own_count_q != '0 && adram_writer_refresh_ready;
  assign own_tail = own_head_q + own_count_q[QUEUE_PTR_W-1:0];
  assign own_tail_acl = own_take[0] ? own_tail + 1'b1 : own_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_head_q  <= '0;
      own_count_q <= '0;
    end else begin
      own_head_q <= own_head_q + QUEUE_PTR_W'(own_pop);
      own_count_q <= own_count_q - QUEUE_COUNT_W'(own_pop) + QUEUE_COUNT_W'(own_take[0])
          + QUEUE_COUNT_W'(own_take[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (own_take[0]) begin
      own_slot_q[own_tail] <= fail_slot_q10[0];
    end
    if (own_take[1]) begin
      own_slot_q[own_tail_acl] <= fail_slot_q10[1];
    end
  end

  // REFRESH QUEUE
  a_queue_packed :
  assert property ((place_valid_q & (place_valid_q + 1'b1)) == '0);

  a_queue_no_overflow :
  assert property ($countones(place_valid_q) == own_count_q);

  a_queue_head :
  assert property (adram_writer_refresh_valid == (own_count_q != '0));

  a_queue_order :
  assert property (adram_writer_refresh_valid |-> adram_writer_refresh_slot == own_slot_q[own_index[0]]);

  for (genvar place = 1; place < QUEUE_PLACES; place++) begin : g_queue_place
    a_queue_place_order :
    assert property (place_valid_q[place] |-> place_slot_q[place] == own_slot_q[own_index[place]]);

    for (genvar other = 0; other < place; other++) begin : g_queue_pair
      a_queue_slot_once :
      assert property (place_valid_q[place] |-> place_slot_q[place] != place_slot_q[other]);
    end
  end

  a_queue_drop_count :
  assert property (adram_csr_refresh_drop == own_drop_count);

endmodule

bind sol_adram sol_adram_chk u_sol_adram_chk (
    .*,
    .write_en(writer_adram_write.en)
);

// verilator lint_on SYNCASYNCNET
