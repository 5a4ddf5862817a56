// Byte-select crossbar that builds the route and ACL search keys.
module sol_keybld_xbar
  import sol_pkg::*;
(
    input  logic [    HDR_BYTES-1:0][           7:0] header_q3,
    input  logic [    PROFILE_W-1:0]                 profile_id_q3,
    input  logic                                     route_v6_q3,
    input  logic [ HDR_OFFSET_W-1:0]                 vrf_offset_q3,
    input  logic [ HDR_OFFSET_W-1:0]                 addr_offset_q3,
    input  logic [ACL_KEY_BYTES-1:0][BYTE_SEL_W-1:0] acl_byte_sel_q3,
    input  logic [   NUM_RANGES-1:0]                 src_range_q3,
    input  logic [   NUM_RANGES-1:0]                 dst_range_q3,
    output logic [  ROUTE_KEY_W-1:0]                 xbar_route_key,
    output logic [    ACL_KEY_W-1:0]                 xbar_acl_key
);

  localparam int HDR_INDEX_W = HDR_OFFSET_W + 1;
  localparam int V4_ADDR_BYTES = V4_ADDR_W / 8;
  localparam int V6_ADDR_BYTES = V6_ADDR_W / 8;
  localparam int ROUTE_PAD_W = ROUTE_KEY_W - VRF_W - V6_ADDR_W;

  // The byte layout below is fixed at 80-bit rows and 16 comparators per port.
  if (ROUTE_PAD_W < 0 || ACL_KEY_W != 8 * ACL_KEY_BYTES || NUM_RANGES != 16) begin : g_size_check
    $error("sol_keybld_xbar needs ROW_W = 80 and NUM_RANGES = 16");
  end

  // Header bytes past the end read as zero
  function automatic logic [7:0] header_byte(logic [HDR_BYTES-1:0][7:0] header,
                                             logic [HDR_INDEX_W-1:0] index);
    if (index < HDR_INDEX_W'(HDR_BYTES)) begin
      return header[index[HDR_OFFSET_W-1:0]];
    end
    return '0;
  endfunction

  // ROUTE KEY
  logic [        VRF_W-1:0]      route_vrf;
  logic [V6_ADDR_BYTES-1:0][7:0] route_addr_bytes;

  always_comb begin
    route_vrf = VRF_W'({
      header_byte(header_q3, HDR_INDEX_W'(vrf_offset_q3)),
      header_byte(header_q3, HDR_INDEX_W'(vrf_offset_q3) + 1'b1)
    });

    for (int i = 0; i < V6_ADDR_BYTES; i++) begin
      if (route_v6_q3 || i < V4_ADDR_BYTES) begin
        route_addr_bytes[V6_ADDR_BYTES-1-i] =
            header_byte(header_q3, HDR_INDEX_W'(addr_offset_q3) + HDR_INDEX_W'(i));
      end else begin
        route_addr_bytes[V6_ADDR_BYTES-1-i] = '0;
      end
    end

    xbar_route_key = {route_vrf, route_addr_bytes, ROUTE_PAD_W'(0)};
  end

  // ACL KEY
  always_comb begin
    for (int k = 0; k < ACL_KEY_BYTES; k++) begin
      if (acl_byte_sel_q3[k] < BYTE_SEL_W'(HDR_BYTES)) begin
        xbar_acl_key[ACL_KEY_W-1-8*k-:8] = header_q3[acl_byte_sel_q3[k][HDR_OFFSET_W-1:0]];
      end else begin
        case (acl_byte_sel_q3[k])
          BSEL_SRC_RANGE_HI: xbar_acl_key[ACL_KEY_W-1-8*k-:8] = src_range_q3[15:8];
          BSEL_SRC_RANGE_LO: xbar_acl_key[ACL_KEY_W-1-8*k-:8] = src_range_q3[7:0];
          BSEL_DST_RANGE_HI: xbar_acl_key[ACL_KEY_W-1-8*k-:8] = dst_range_q3[15:8];
          BSEL_DST_RANGE_LO: xbar_acl_key[ACL_KEY_W-1-8*k-:8] = dst_range_q3[7:0];
          BSEL_PROFILE:      xbar_acl_key[ACL_KEY_W-1-8*k-:8] = 8'(profile_id_q3);
          default:           xbar_acl_key[ACL_KEY_W-1-8*k-:8] = '0;
        endcase
      end
    end
  end

endmodule
