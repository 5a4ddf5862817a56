// Assertions of sol_adram.
// Checkers sample rst_n in disable iff, which the flops use asynchronously.
// verilator lint_off SYNCASYNCNET
module sol_adram_chk
  import sol_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input winner_t                 prio_adram_route_win_q8,
    input winner_t                 prio_adram_acl_win_q8,
    input logic                    write_en,
    input logic                    adram_result_route_err_q10,
    input logic                    adram_result_acl_err_q10,
    input logic    [          1:0] adram_csr_corrected_q10,
    input logic    [          1:0] adram_csr_uncorrectable_q10,
    input logic                    adram_writer_refresh_valid,
    input logic                    adram_writer_refresh_ready,
    input slot_t                   adram_writer_refresh_slot,
    input logic                    adram_csr_refresh_drop,
    input logic    [NUM_BANKS-1:0] ram_rd_en
);

  logic [1:0] hit_q8;
  logic [1:0] hit_q9;
  logic [1:0] hit_q10;
  logic [1:0] error_q10;
  logic refresh_stall;

  assign hit_q8 = {prio_adram_acl_win_q8.hit, prio_adram_route_win_q8.hit};
  assign error_q10 = adram_csr_corrected_q10 | adram_csr_uncorrectable_q10;
  assign refresh_stall = adram_writer_refresh_valid && !adram_writer_refresh_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q9  <= '0;
      hit_q10 <= '0;
    end else begin
      hit_q9  <= hit_q8;
      hit_q10 <= hit_q9;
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
  assert property ({adram_result_acl_err_q10, adram_result_route_err_q10} == adram_csr_uncorrectable_q10);

  // REFRESH HANDSHAKE
  a_refresh_known :
  assert property (!$isunknown(adram_writer_refresh_valid));

  a_refresh_slot_known :
  assert property (adram_writer_refresh_valid |-> !$isunknown(adram_writer_refresh_slot));

  a_refresh_hold_valid :
  assert property (refresh_stall |=> adram_writer_refresh_valid);

  a_refresh_hold_slot :
  assert property (refresh_stall |=> $stable(adram_writer_refresh_slot));

endmodule

bind sol_adram sol_adram_chk u_sol_adram_chk (
    .*,
    .write_en(writer_adram_write.en)
);

// verilator lint_on SYNCASYNCNET
