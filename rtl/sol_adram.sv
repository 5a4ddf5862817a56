// Associated-data RAMs of the banks, read by the lookup winners.
module sol_adram
  import sol_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  winner_t         prio_adram_route_win_q8,
    input  winner_t         prio_adram_acl_win_q8,
    input  ad_write_t       writer_adram_write,
    output ad_t             adram_result_route_data_q10,
    output ad_t             adram_result_acl_data_q10,
    output logic            adram_result_route_err_q10,
    output logic            adram_result_acl_err_q10,
    output logic      [1:0] adram_csr_corrected_q10,      // {acl, route}
    output logic      [1:0] adram_csr_uncorrectable_q10,  // {acl, route}
    output slot_t           adram_csr_err_slot_q10,
    output logic            adram_writer_refresh_valid,
    input  logic            adram_writer_refresh_ready,
    output slot_t           adram_writer_refresh_slot,
    output logic            adram_writer_refresh_poison,  // a lookup saw the word uncorrectable
    output logic      [1:0] adram_csr_refresh_drop        // requests dropped at this edge
);

  localparam int NUM_SIDES = 2;  // 0 route, 1 ACL
  localparam int SIDE_ROUTE = 0;
  localparam int SIDE_ACL = 1;
  localparam int REFRESH_DEPTH = 4;
  localparam int REFRESH_COUNT_W = $clog2(REFRESH_DEPTH + 1);

  if (AD_CODE_W != AD_WORD_W + $clog2(AD_WORD_W + $clog2(AD_WORD_W + 1) + 1) + 1)
  begin : g_bad_code_w
    $error("AD_CODE_W does not match the SECDED code of AD_WORD_W bits");
  end

  winner_t [NUM_SIDES-1:0] win_q8;

  assign win_q8[SIDE_ROUTE] = prio_adram_route_win_q8;
  assign win_q8[SIDE_ACL]   = prio_adram_acl_win_q8;

  // WRITE PORT
  logic [AD_CODE_W-1:0] write_code;
  logic [AD_CODE_W-1:0] write_flip_mask;
  logic [AD_CODE_W-1:0] ram_wr_data;

  sol_secded_enc #(
      .DATA_W(AD_WORD_W)
  ) u_enc (
      .data({writer_adram_write.poison, writer_adram_write.data}),
      .code(write_code)
  );

  // Injection inverts code bit 0, or bits 0 and 1
  always_comb begin
    write_flip_mask = '0;
    write_flip_mask[0] = writer_adram_write.inject_flips != 2'd0;
    write_flip_mask[1] = writer_adram_write.inject_flips[1];
  end

  assign ram_wr_data = write_code ^ write_flip_mask;

  // BANK RAMS
  // Route and ACL winners never share a bank, because each bank belongs to
  // one table, so every bank serves at most one read.
  logic [NUM_BANKS-1:0] ram_rd_en;
  logic [NUM_BANKS-1:0] ram_wr_en;
  logic [NUM_BANKS-1:0][AD_CODE_W-1:0] ram_rd_data_q9;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic route_sel;
    logic acl_sel;
    row_idx_t rd_row;

    assign route_sel = win_q8[SIDE_ROUTE].hit && win_q8[SIDE_ROUTE].slot.bank == bank_idx_t'(bank);
    assign acl_sel = win_q8[SIDE_ACL].hit && win_q8[SIDE_ACL].slot.bank == bank_idx_t'(bank);
    assign ram_rd_en[bank] = route_sel || acl_sel;
    assign rd_row = route_sel ? win_q8[SIDE_ROUTE].slot.row : win_q8[SIDE_ACL].slot.row;
    assign ram_wr_en[bank] = writer_adram_write.en && writer_adram_write.slot.bank == bank_idx_t'(bank);

    sol_ram_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH(AD_CODE_W)
    ) u_ram (
        .clk    (clk),
        .rd_en  (ram_rd_en[bank]),
        .rd_addr(rd_row),
        .rd_data(ram_rd_data_q9[bank]),
        .wr_en  (ram_wr_en[bank]),
        .wr_addr(writer_adram_write.slot.row),
        .wr_data(ram_wr_data)
    );
  end

  // CHECK AND CORRECT
  logic  [NUM_SIDES-1:0] hit_q9;
  slot_t [NUM_SIDES-1:0] slot_q9;
  logic  [NUM_SIDES-1:0][AD_WORD_W-1:0] fixed_word;
  logic  [NUM_SIDES-1:0] single_error;
  logic  [NUM_SIDES-1:0] double_error;
  logic  [NUM_SIDES-1:0] poisoned;
  logic  [NUM_SIDES-1:0] fail_q9;
  ad_t   [NUM_SIDES-1:0] data_q10;
  logic  [NUM_SIDES-1:0] corrected_q10;
  logic  [NUM_SIDES-1:0] uncorrectable_q10;
  logic  [NUM_SIDES-1:0] poisoned_q10;
  slot_t [NUM_SIDES-1:0] fail_slot_q10;

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hit_q9[side] <= 1'b0;
      end else begin
        hit_q9[side] <= win_q8[side].hit;
      end
    end

    always_ff @(posedge clk) begin
      if (win_q8[side].hit) begin
        slot_q9[side] <= win_q8[side].slot;
      end
    end

    sol_secded_dec #(
        .DATA_W(AD_WORD_W)
    ) u_dec (
        .code        (ram_rd_data_q9[slot_q9[side].bank]),
        .data        (fixed_word[side]),
        .single_error(single_error[side]),
        .double_error(double_error[side])
    );

    // A poisoned word is an error of its own, with no count and no refresh
    assign poisoned[side] = fixed_word[side][AD_W] && !double_error[side];
    assign fail_q9[side] = hit_q9[side] && !poisoned[side] &&
        (single_error[side] || double_error[side]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        corrected_q10[side] <= 1'b0;
        uncorrectable_q10[side] <= 1'b0;
        poisoned_q10[side] <= 1'b0;
      end else begin
        corrected_q10[side] <= hit_q9[side] && single_error[side] && !poisoned[side];
        uncorrectable_q10[side] <= hit_q9[side] && double_error[side];
        poisoned_q10[side] <= hit_q9[side] && poisoned[side];
      end
    end

    always_ff @(posedge clk) begin
      if (hit_q9[side]) begin
        data_q10[side] <= fixed_word[side][AD_W-1:0];
      end
      if (fail_q9[side]) begin
        fail_slot_q10[side] <= slot_q9[side];
      end
    end
  end

  assign adram_result_route_data_q10 = data_q10[SIDE_ROUTE];
  assign adram_result_acl_data_q10 = data_q10[SIDE_ACL];
  assign adram_result_route_err_q10 = uncorrectable_q10[SIDE_ROUTE] || poisoned_q10[SIDE_ROUTE];
  assign adram_result_acl_err_q10 = uncorrectable_q10[SIDE_ACL] || poisoned_q10[SIDE_ACL];
  assign adram_csr_corrected_q10 = corrected_q10;
  assign adram_csr_uncorrectable_q10 = uncorrectable_q10;

  // ERROR CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adram_csr_err_slot_q10 <= '0;
    end else if (fail_q9[SIDE_ROUTE]) begin
      adram_csr_err_slot_q10 <= slot_q9[SIDE_ROUTE];
    end else if (fail_q9[SIDE_ACL]) begin
      adram_csr_err_slot_q10 <= slot_q9[SIDE_ACL];
    end
  end

  // REFRESH QUEUE
  // One queue in request order with the head at place 0. Requests of the
  // q10 flags enter at the next edge, and each is compared with the places
  // as they stand before that edge, the one the writer takes included.
  // Route and ACL winners never share a bank, so the two requests of one
  // edge never carry the same slot and are not compared with each other.
  logic  [      NUM_SIDES-1:0]                    refresh_request;
  logic  [      NUM_SIDES-1:0][REFRESH_DEPTH-1:0] refresh_same_slot;
  logic  [      NUM_SIDES-1:0]                    refresh_new;
  logic  [      NUM_SIDES-1:0]                    refresh_take;
  logic  [      NUM_SIDES-1:0]                    refresh_lost;
  logic  [  REFRESH_DEPTH-1:0]                    place_valid_q;
  slot_t [  REFRESH_DEPTH-1:0]                    place_slot_q;
  logic  [  REFRESH_DEPTH-1:0]                    place_poison_q;
  logic  [  REFRESH_DEPTH-1:0]                    place_merge_poison;
  logic  [  REFRESH_DEPTH-1:0]                    place_poison_next;
  logic  [REFRESH_COUNT_W-1:0]                    place_count;
  logic  [REFRESH_COUNT_W-1:0]                    place_count_after_pop;
  logic  [REFRESH_COUNT_W-1:0]                    route_place;
  logic  [REFRESH_COUNT_W-1:0]                    acl_place;
  logic  [REFRESH_COUNT_W-1:0]                    place_count_next;
  logic                                           refresh_pop;
  logic  [  REFRESH_DEPTH-1:0]                    place_valid_next;
  slot_t [  REFRESH_DEPTH-1:0]                    place_slot_next;
  logic  [  REFRESH_DEPTH-1:0]                    place_load;

  // Merge compare
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_request
    assign refresh_request[side] = corrected_q10[side] || uncorrectable_q10[side];

    for (genvar place = 0; place < REFRESH_DEPTH; place++) begin : g_compare
      assign refresh_same_slot[side][place] = place_valid_q[place]
          && place_slot_q[place] == fail_slot_q10[side];
    end

    assign refresh_new[side] = refresh_request[side] && !(|refresh_same_slot[side]);
  end

  // A merged request that saw the word uncorrectable makes the waiting one
  // poison too. Merged into the head taken at this edge, it changes nothing.
  for (genvar place = 0; place < REFRESH_DEPTH; place++) begin : g_merge_poison
    assign place_merge_poison[place] =
        (refresh_same_slot[SIDE_ROUTE][place] && uncorrectable_q10[SIDE_ROUTE]) ||
        (refresh_same_slot[SIDE_ACL][place] && uncorrectable_q10[SIDE_ACL]);
  end

  // Places taken and dropped
  // A place freed by the writer at this edge is not offered to the requests
  // of the same edge.
  always_comb begin
    place_count = '0;
    for (int place = 0; place < REFRESH_DEPTH; place++) begin
      place_count = place_count + REFRESH_COUNT_W'(place_valid_q[place]);
    end
  end

  assign refresh_take[SIDE_ROUTE] = refresh_new[SIDE_ROUTE]
      && place_count < REFRESH_COUNT_W'(REFRESH_DEPTH);
  assign refresh_take[SIDE_ACL] = refresh_new[SIDE_ACL]
      && place_count + REFRESH_COUNT_W'(refresh_take[SIDE_ROUTE]) < REFRESH_COUNT_W'(REFRESH_DEPTH);
  assign refresh_lost = refresh_new & ~refresh_take;

  assign adram_csr_refresh_drop = 2'(refresh_lost[SIDE_ROUTE]) + 2'(refresh_lost[SIDE_ACL]);

  // Shift and append
  assign refresh_pop = place_valid_q[0] && adram_writer_refresh_ready;
  assign place_count_after_pop = place_count - REFRESH_COUNT_W'(refresh_pop);
  assign route_place = place_count_after_pop;
  assign acl_place = place_count_after_pop + REFRESH_COUNT_W'(refresh_take[SIDE_ROUTE]);
  assign place_count_next = acl_place + REFRESH_COUNT_W'(refresh_take[SIDE_ACL]);

  for (genvar place = 0; place < REFRESH_DEPTH; place++) begin : g_place
    slot_t shifted_slot;
    logic  shifted_poison;
    logic  route_here;
    logic  acl_here;

    if (place == REFRESH_DEPTH - 1) begin : g_last
      assign shifted_slot = place_slot_q[place];
      assign shifted_poison = !refresh_pop && (place_poison_q[place] || place_merge_poison[place]);
    end else begin : g_inner
      assign shifted_slot = refresh_pop ? place_slot_q[place+1] : place_slot_q[place];
      assign shifted_poison = refresh_pop ?
          (place_poison_q[place+1] || place_merge_poison[place+1]) :
          (place_poison_q[place] || place_merge_poison[place]);
    end

    assign route_here = refresh_take[SIDE_ROUTE] && route_place == REFRESH_COUNT_W'(place);
    assign acl_here = refresh_take[SIDE_ACL] && acl_place == REFRESH_COUNT_W'(place);
    assign place_valid_next[place] = place_count_next > REFRESH_COUNT_W'(place);
    assign place_load[place] = refresh_pop || route_here || acl_here;
    assign place_slot_next[place] = route_here ? fail_slot_q10[SIDE_ROUTE]
        : acl_here ? fail_slot_q10[SIDE_ACL] : shifted_slot;
    assign place_poison_next[place] = route_here ? uncorrectable_q10[SIDE_ROUTE]
        : acl_here ? uncorrectable_q10[SIDE_ACL] : shifted_poison;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q  <= '0;
      place_poison_q <= '0;
    end else begin
      place_valid_q  <= place_valid_next;
      place_poison_q <= place_poison_next & place_valid_next;
    end
  end

  for (genvar place = 0; place < REFRESH_DEPTH; place++) begin : g_place_slot
    always_ff @(posedge clk) begin
      if (place_load[place]) begin
        place_slot_q[place] <= place_slot_next[place];
      end
    end
  end

  // REFRESH OUTPUT
  assign adram_writer_refresh_valid = place_valid_q[0];
  assign adram_writer_refresh_slot  = place_slot_q[0];
  assign adram_writer_refresh_poison = place_poison_q[0];

endmodule
