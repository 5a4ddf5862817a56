// L4 port range comparators of the key builder.
module sol_keybld_range
  import sol_pkg::*;
(
    input  logic         [ L4_PORT_W-1:0] src_port_q2,
    input  logic         [ L4_PORT_W-1:0] dst_port_q2,
    input  range_table_t                  csr_keybld_ranges,
    output logic         [NUM_RANGES-1:0] range_src_hit,
    output logic         [NUM_RANGES-1:0] range_dst_hit
);

  always_comb begin
    for (int i = 0; i < NUM_RANGES; i++) begin
      range_src_hit[i] = (src_port_q2 >= csr_keybld_ranges[i].lo)
          && (src_port_q2 <= csr_keybld_ranges[i].hi);
      range_dst_hit[i] = (dst_port_q2 >= csr_keybld_ranges[NUM_RANGES+i].lo)
          && (dst_port_q2 <= csr_keybld_ranges[NUM_RANGES+i].hi);
    end
  end

endmodule
