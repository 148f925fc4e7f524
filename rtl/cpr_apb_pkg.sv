// =============================================================================
// cpr_apb_pkg.sv : APB4 register write merging
// =============================================================================

package cpr_apb_pkg;

  localparam int APB_DATA_BITS = 32;
  localparam int APB_STROBES = APB_DATA_BITS / 8;

  typedef logic [APB_DATA_BITS-1:0] apb_data_t;
  typedef logic [APB_STROBES-1:0] apb_strobe_t;

  // Byte mask of the write strobes
  function automatic apb_data_t strobe_mask(input apb_strobe_t strobe);
    apb_data_t mask;
    for (int lane = 0; lane < APB_STROBES; lane++) begin
      mask[8*lane+:8] = {8{strobe[lane]}};
    end
    return mask;
  endfunction

  // Register value after a write, bytes without a strobe kept
  function automatic apb_data_t merge_write(input apb_data_t current, input apb_data_t data,
                                            input apb_strobe_t strobe);
    apb_data_t mask;
    mask = strobe_mask(strobe);
    return (current & ~mask) | (data & mask);
  endfunction

endpackage
