// Layout configurations of units laid out alone

package cpn_layout_pkg;

  import cpn_pkg::*;

  // Root of the longest chain, at the widest bus and channel count
  function automatic cpn_cfg_t layout_cfg_root();
    cpn_cfg_t cfg;
    cfg = CPN_CFG_DEFAULT;
    cfg.num_nodes = MAX_NODES;
    cfg.bus_width = 32;
    cfg.channels = MAX_CHANNELS;
    cfg.log_depth = MAX_LOG_DEPTH;
    return cfg;
  endfunction

  // One engine serving its full share of macros, all four geometries
  function automatic cpn_cfg_t layout_cfg_engine();
    cpn_cfg_t cfg;
    cfg = CPN_CFG_DEFAULT;
    cfg.num_macros = MACROS_PER_ENGINE;
    for (int m = 0; m < MACROS_PER_ENGINE; m++) cfg.macro_type[m] = 2'(m % MAX_GEOM_TYPES);
    return cfg;
  endfunction

  // Loader with scrub, for the largest macro count
  function automatic cpn_cfg_t layout_cfg_loader();
    cpn_cfg_t cfg;
    cfg = CPN_CFG_DEFAULT;
    cfg.build = BUILD_FLIGHT;
    cfg.num_macros = MAX_MACROS;
    for (int m = 0; m < MAX_MACROS; m++) cfg.macro_type[m] = 2'(m % MAX_GEOM_TYPES);
    return cfg;
  endfunction

  // Core wrapper at a representative size: 256 inputs, 256 outputs, 8
  // internal chains and the 512 boundary cells in 4 WBR chains of 128
  function automatic cpn_wrapper_cfg_t layout_cfg_wrapper();
    cpn_wrapper_cfg_t cfg;
    cfg.inputs = 256;
    cfg.outputs = 256;
    cfg.chains = 8;
    cfg.wbr_chains = 4;
    return cfg;
  endfunction

  // Safe values of that wrapper, with both ones and zeros in every byte
  localparam logic [255:0] WRAPPER_SAFE_INPUTS = {32{8'h5A}};
  localparam logic [255:0] WRAPPER_SAFE_OUTPUTS = {32{8'h13}};

endpackage
