// Testbench configurations

package tb_cfg_pkg;

  import cpn_pkg::*;

  // Selection values of tb_top's CFG_SEL
  localparam int TB_CFG_DEFAULT = 0;
  localparam int TB_CFG_ONE_NODE = 1;
  localparam int TB_CFG_NET8 = 2;
  localparam int TB_CFG_NET64 = 3;
  localparam int TB_CFG_GEOM_MIN = 4;
  localparam int TB_CFG_GEOM_MAX = 5;
  localparam int TB_CFG_MACROS512 = 6;
  localparam int TB_CFG_WIDE_NODE = 7;
  localparam int TB_CFG_FLIGHT = 8;
  localparam int TB_CFG_FLIGHT_ONE_NODE = 9;
  localparam int TB_CFG_FLIGHT_NET64 = 10;
  localparam int TB_CFG_FLIGHT_MACROS512 = 11;

  // Wrapped nodes of the 64-node selections: both ends, both sides of the middle
  localparam int TB_WRAPPED_NET64[7] = '{0, 1, 2, 31, 32, 62, 63};

  // Geometries at the ends of the macro ranges
  localparam cpn_geom_t GEOM_MIN_ALL = '{
      depth: 64,
      width: 8,
      col_mux: 4,
      spare_cols: 1,
      spare_rows: 0,
      mirror: 1'b0
  };

  localparam cpn_geom_t GEOM_MIN_DEPTH_MUX16 = '{
      depth: 64,
      width: 8,
      col_mux: 16,
      spare_cols: 1,
      spare_rows: 2,
      mirror: 1'b1
  };

  localparam cpn_geom_t GEOM_MIN_DEPTH_WIDE = '{
      depth: 64,
      width: 144,
      col_mux: 8,
      spare_cols: 4,
      spare_rows: 1,
      mirror: 1'b1
  };

  localparam cpn_geom_t GEOM_MAX_DEPTH_NARROW = '{
      depth: 16384,
      width: 8,
      col_mux: 4,
      spare_cols: 1,
      spare_rows: 0,
      mirror: 1'b0
  };

  localparam cpn_geom_t GEOM_MAX_ALL = '{
      depth: 16384,
      width: 144,
      col_mux: 16,
      spare_cols: 4,
      spare_rows: 2,
      mirror: 1'b1
  };

  localparam cpn_geom_t GEOM_MAX_DEPTH_MUX8 = '{
      depth: 16384,
      width: 72,
      col_mux: 8,
      spare_cols: 2,
      spare_rows: 2,
      mirror: 1'b0
  };

  // Type index of every macro, cycling through the four geometries
  function automatic logic [MAX_MACROS-1:0][1:0] tb_cycle_types();
    logic [MAX_MACROS-1:0][1:0] types;
    for (int m = 0; m < MAX_MACROS; m++) types[m] = 2'(m % MAX_GEOM_TYPES);
    return types;
  endfunction

  function automatic cpn_cfg_t tb_cfg_sizes(input int sel);
    cpn_cfg_t cfg;
    cfg = CPN_CFG_DEFAULT;
    case (sel)
      TB_CFG_ONE_NODE: begin
        cfg.num_nodes = 1;
        cfg.bus_width = 8;
        cfg.channels = 1;
        cfg.log_depth = 1;
        cfg.num_macros = 1;
        cfg.geom = '{GEOM_MID, GEOM_LARGE, GEOM_WIDE, GEOM_SMALL};
        cfg.macro_type = '0;
      end
      TB_CFG_NET8: begin
        cfg.num_nodes  = 8;
        cfg.bus_width  = 16;
        cfg.channels   = 32;
        cfg.log_depth  = 4;
        cfg.num_macros = 2;
      end
      TB_CFG_NET64: begin
        cfg.num_nodes  = 64;
        cfg.bus_width  = 32;
        cfg.channels   = 4;
        cfg.log_depth  = 16;
        cfg.num_macros = 1;
        cfg.macro_type = '0;
      end
      TB_CFG_GEOM_MIN: begin
        cfg.num_nodes = 2;
        cfg.geom = '{
            GEOM_MAX_DEPTH_NARROW,
            GEOM_MIN_DEPTH_WIDE,
            GEOM_MIN_DEPTH_MUX16,
            GEOM_MIN_ALL
        };
        cfg.num_macros = 4;
      end
      TB_CFG_GEOM_MAX: begin
        cfg.num_nodes = 2;
        cfg.geom = '{GEOM_MIN_DEPTH_WIDE, GEOM_MAX_DEPTH_MUX8, GEOM_MAX_DEPTH_NARROW, GEOM_MAX_ALL};
        cfg.num_macros = 4;
      end
      TB_CFG_MACROS512: begin
        cfg.num_nodes = 1;
        cfg.channels = 1;
        cfg.num_macros = MAX_MACROS;
        cfg.geom = '{GEOM_WIDE, GEOM_MIN_DEPTH_MUX16, GEOM_MIN_DEPTH_WIDE, GEOM_MIN_ALL};
        cfg.macro_type = tb_cycle_types();
      end
      TB_CFG_WIDE_NODE: begin
        cfg.num_nodes  = 1;
        cfg.bus_width  = 32;
        cfg.channels   = 32;
        cfg.log_depth  = 16;
        cfg.num_macros = 1;
        cfg.macro_type = '0;
      end
      default: ;
    endcase
    return cfg;
  endfunction

  // Nodes whose core model sits inside a core wrapper
  function automatic logic [MAX_NODES-1:0] tb_wrapped_nodes(input int sel);
    logic [MAX_NODES-1:0] wrapped;
    wrapped = '0;
    case (sel)
      TB_CFG_DEFAULT, TB_CFG_FLIGHT: begin
        wrapped[0] = 1'b1;
        wrapped[1] = 1'b1;
        wrapped[3] = 1'b1;
      end
      TB_CFG_NET64, TB_CFG_FLIGHT_NET64: begin
        foreach (TB_WRAPPED_NET64[i]) wrapped[TB_WRAPPED_NET64[i]] = 1'b1;
      end
      default: ;
    endcase
    return wrapped;
  endfunction

  // Wrapper of every wrapped core model: 8 inputs, 5 outputs, the two top channels for the
  // WBR chains and the channels below them for the internal chains
  localparam int TB_WRAP_INPUTS = 8;
  localparam int TB_WRAP_OUTPUTS = 5;
  localparam int TB_WRAP_WBR_CHAINS = 2;
  localparam logic [TB_WRAP_INPUTS-1:0] TB_WRAP_SAFE_INPUTS = 8'h5A;
  localparam logic [TB_WRAP_OUTPUTS-1:0] TB_WRAP_SAFE_OUTPUTS = 5'h13;

  function automatic cpn_wrapper_cfg_t tb_wrapper_cfg(input int channels);
    cpn_wrapper_cfg_t cfg;
    cfg.inputs = TB_WRAP_INPUTS;
    cfg.outputs = TB_WRAP_OUTPUTS;
    cfg.chains = channels > TB_WRAP_WBR_CHAINS ? channels - TB_WRAP_WBR_CHAINS : 1;
    cfg.wbr_chains = TB_WRAP_WBR_CHAINS;
    return cfg;
  endfunction

  // Flight selections take the geometry of their ground counterpart
  function automatic cpn_cfg_t tb_cfg(input int sel);
    cpn_cfg_t cfg;
    case (sel)
      TB_CFG_FLIGHT: cfg = tb_cfg_sizes(TB_CFG_DEFAULT);
      TB_CFG_FLIGHT_ONE_NODE: cfg = tb_cfg_sizes(TB_CFG_ONE_NODE);
      TB_CFG_FLIGHT_NET64: cfg = tb_cfg_sizes(TB_CFG_NET64);
      TB_CFG_FLIGHT_MACROS512: cfg = tb_cfg_sizes(TB_CFG_MACROS512);
      default: return tb_cfg_sizes(sel);
    endcase
    cfg.build = BUILD_FLIGHT;
    return cfg;
  endfunction

endpackage
