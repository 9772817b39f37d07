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

endpackage
