// Capelin-PSN shared definitions

package cpn_pkg;

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------

  // Not every build uses every limit
  /* verilator lint_off UNUSEDPARAM */
  localparam int MAX_NODES = 64;
  localparam int MAX_CHANNELS = 32;
  localparam int MAX_MACROS = 512;
  localparam int MAX_GEOM_TYPES = 4;
  localparam int MACROS_PER_ENGINE = 32;
  localparam int MAX_ENGINES = MAX_MACROS / MACROS_PER_ENGINE;
  localparam int MAX_LOG_DEPTH = 16;
  localparam int MAX_PAYLOAD_WORDS = 1024;
  localparam int MAILBOX_WORDS = 256;
  localparam int MAX_SPARE_COLS = 4;
  localparam int MAX_SPARE_ROWS = 2;
  localparam int MAX_MEM_WIDTH = 144;
  localparam int MAX_RAW_WIDTH = MAX_MEM_WIDTH + MAX_SPARE_COLS;
  localparam int MAX_MEM_DEPTH = 16384;
  localparam int MAX_COL_MUX = 16;
  localparam int MEM_ADDR_W = 14;
  localparam int RAW_ADDR_W = 15;
  localparam int ROW_ADDR_W = 12;
  localparam int IO_INDEX_W = 8;
  localparam int MAX_CAPTURE = 16;
  localparam int MAX_CHAIN = 65536;
  /* verilator lint_on UNUSEDPARAM */

  localparam int WORD_W = 32;
  // Byte enables of a word, on the flight ports only
  /* verilator lint_off UNUSEDPARAM */
  localparam int KEEP_W = WORD_W / 8;
  /* verilator lint_on UNUSEDPARAM */
  localparam int SEQ_W = 16;
  localparam int LEN_W = 11;
  localparam int NODE_W = 6;
  localparam int MACRO_W = 9;
  localparam int FRAME_W = 13;
  localparam int PATTERN_W = 16;
  localparam int SHIFT_W = 16;

  // Quiet cycles after a capture marker on top of the longest capture window
  localparam int CAPTURE_MARGIN = 4;

  // Header sync byte
  localparam logic [7:0] SYNC_BYTE = 8'hC5;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef enum logic [0:0] {
    BUILD_GROUND = 1'b0,
    BUILD_FLIGHT = 1'b1
  } cpn_build_e;

  // One macro geometry. depth is a power of two.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned col_mux;
    int unsigned spare_cols;
    int unsigned spare_rows;
    bit          mirror;
  } cpn_geom_t;

  typedef struct packed {
    cpn_build_e                                  build;
    int unsigned                                 num_nodes;
    int unsigned                                 bus_width;
    int unsigned                                 channels;
    int unsigned                                 log_depth;
    int unsigned                                 num_macros;
    cpn_geom_t [MAX_GEOM_TYPES-1:0]              geom;
    logic [MAX_MACROS-1:0][1:0]                  macro_type;
    logic [31:0]                                 idcode;
  } cpn_cfg_t;

  localparam cpn_geom_t GEOM_SMALL = '{
    depth: 64,
    width: 8,
    col_mux: 4,
    spare_cols: 1,
    spare_rows: 0,
    mirror: 1'b0
  };

  localparam cpn_geom_t GEOM_MID = '{
    depth: 1024,
    width: 39,
    col_mux: 8,
    spare_cols: 2,
    spare_rows: 1,
    mirror: 1'b1
  };

  localparam cpn_geom_t GEOM_LARGE = '{
    depth: 16384,
    width: 144,
    col_mux: 16,
    spare_cols: 4,
    spare_rows: 2,
    mirror: 1'b1
  };

  localparam cpn_geom_t GEOM_WIDE = '{
    depth: 256,
    width: 72,
    col_mux: 4,
    spare_cols: 4,
    spare_rows: 2,
    mirror: 1'b0
  };

  // Default: four cores, four macros, one of each geometry
  localparam cpn_cfg_t CPN_CFG_DEFAULT = '{
    build: BUILD_GROUND,
    num_nodes: 4,
    bus_width: 32,
    channels: 8,
    log_depth: 8,
    num_macros: 4,
    geom: '{GEOM_WIDE, GEOM_LARGE, GEOM_MID, GEOM_SMALL},
    macro_type: {{(MAX_MACROS - 4) {2'd0}}, 2'd3, 2'd2, 2'd1, 2'd0},
    idcode: 32'h1CA5_E001
  };

  // Flight build of the default sizes, unused in the ground build
  /* verilator lint_off UNUSEDPARAM */
  localparam cpn_cfg_t CPN_CFG_FLIGHT = '{
    build: BUILD_FLIGHT,
    num_nodes: CPN_CFG_DEFAULT.num_nodes,
    bus_width: CPN_CFG_DEFAULT.bus_width,
    channels: CPN_CFG_DEFAULT.channels,
    log_depth: CPN_CFG_DEFAULT.log_depth,
    num_macros: CPN_CFG_DEFAULT.num_macros,
    geom: CPN_CFG_DEFAULT.geom,
    macro_type: CPN_CFG_DEFAULT.macro_type,
    idcode: CPN_CFG_DEFAULT.idcode
  };
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Configuration helpers
  // ---------------------------------------------------------------------------

  // Each helper reads only its own fields of the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned cpn_num_engines(input cpn_cfg_t cfg);
    return (cfg.num_macros + MACROS_PER_ENGINE - 1) / MACROS_PER_ENGINE;
  endfunction

  function automatic cpn_geom_t cpn_macro_geom(input cpn_cfg_t cfg, input int unsigned macro);
    return cfg.geom[cfg.macro_type[macro]];
  endfunction

  // Raw words: logical depth plus the spare rows at the top
  function automatic int unsigned cpn_raw_depth(input cpn_geom_t geom);
    return geom.depth + geom.spare_rows * geom.col_mux;
  endfunction

  function automatic int unsigned cpn_raw_width(input cpn_geom_t geom);
    return geom.width + geom.spare_cols;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Packets
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    PKT_STREAM       = 4'h1,
    PKT_CONFIG       = 4'h2,
    PKT_REPAIR       = 4'h3,
    PKT_MBIST        = 4'h4,
    PKT_CONTROL      = 4'h5,
    PKT_LBIST        = 4'h6,
    PKT_ACK          = 4'h8,
    PKT_ERROR        = 4'h9,
    PKT_STATUS       = 4'hA,
    PKT_FAIL_LOG     = 4'hB,
    PKT_MBIST_RESULT = 4'hC,
    PKT_LBIST_RESULT = 4'hD
  } cpn_pkt_type_e;

  // Header word 0 is bits [63:32] and goes first on the port
  typedef struct packed {
    logic [7:0]        sync;
    cpn_pkt_type_e     ptype;
    logic              rs;
    logic [3:0]        t_minus1;
    logic              ack_req;
    logic [2:0]        reserved0;
    logic [LEN_W-1:0]  length;
    logic [SEQ_W-1:0]  seq;
    logic [7:0]        reserved1;
    logic [7:0]        crc8;
  } cpn_hdr_t;

  typedef enum logic [0:0] {
    SRC_PORT    = 1'b0,
    SRC_MAILBOX = 1'b1
  } cpn_src_e;

  typedef enum logic [3:0] {
    CAUSE_NONE      = 4'h0,
    CAUSE_HEADER    = 4'h1,
    CAUSE_LENGTH    = 4'h2,
    CAUSE_TYPE      = 4'h3,
    CAUSE_SEQ       = 4'h4,
    CAUSE_CRC       = 4'h5,
    CAUSE_RS        = 4'h6,
    CAUSE_RS_OFF    = 4'h7,
    CAUSE_FRAMING   = 4'h8,
    CAUSE_REFUSED   = 4'h9,
    CAUSE_ABORTED   = 4'hA
  } cpn_cause_e;

  // CRC-8 over the 56 header bits ahead of the check byte, polynomial 0x07,
  // initial value zero, most significant bit first
  function automatic logic [7:0] cpn_crc8(input logic [55:0] bits);
    logic [7:0] crc;
    crc = 8'h00;
    for (int i = 55; i >= 0; i--) begin
      logic feedback;
      feedback = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h07;
    end
    return crc;
  endfunction

  function automatic logic cpn_hdr_ok(input cpn_hdr_t hdr);
    return hdr.sync == SYNC_BYTE && hdr.reserved0 == '0 && hdr.reserved1 == '0 &&
        hdr.crc8 == cpn_crc8(hdr[63:8]);
  endfunction

  // RS flag of a header, read from its word 0 as the word goes by on a port.
  // Only the flag of the header is read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic cpn_hdr_word0_rs(input logic [WORD_W-1:0] word0);
    cpn_hdr_t hdr;
    hdr = cpn_hdr_t'({word0, WORD_W'(0)});
    return hdr.rs;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic cpn_type_is_ingress(input logic [3:0] ptype);
    return ptype inside {PKT_STREAM, PKT_CONFIG, PKT_REPAIR, PKT_MBIST, PKT_CONTROL, PKT_LBIST};
  endfunction

  // Residue modulo three without a divider
  function automatic logic [1:0] cpn_mod3(input logic [LEN_W-1:0] value);
    logic [1:0] residue;
    residue = 2'd0;
    for (int bit_index = LEN_W - 1; bit_index >= 0; bit_index--) begin
      case ({
        residue, value[bit_index]
      })
        3'b000:  residue = 2'd0;
        3'b001:  residue = 2'd1;
        3'b010:  residue = 2'd2;
        3'b011:  residue = 2'd0;
        3'b100:  residue = 2'd1;
        3'b101:  residue = 2'd2;
        default: residue = 2'd0;
      endcase
    end
    return residue;
  endfunction

  // Data words of one RS codeword at correction capability t
  function automatic int unsigned cpn_rs_data_words(input int unsigned t);
    return (255 - 2 * t) / 4;
  endfunction

  // Parity words of one RS codeword, odd t padded with two zero symbols
  function automatic int unsigned cpn_rs_parity_words(input int unsigned t);
    return (2 * t + 3) / 4;
  endfunction

  // ---------------------------------------------------------------------------
  // Committed packets from the buffer to the dispatcher and the units
  // ---------------------------------------------------------------------------

  typedef struct packed {
    cpn_pkt_type_e    ptype;
    cpn_src_e         src;
    logic             ack_req;
    logic [LEN_W-1:0] length;
    logic [SEQ_W-1:0] seq;
  } cpn_pkt_desc_t;

  // One payload word. A packet of length zero is a single beat with empty set.
  typedef struct packed {
    cpn_pkt_desc_t    desc;
    logic             sop;
    logic             eop;
    logic             empty;
    logic [WORD_W-1:0] data;
  } cpn_pkt_beat_t;

  // ---------------------------------------------------------------------------
  // Responses from the units to the merger and the response framer
  // ---------------------------------------------------------------------------

  typedef enum logic [0:0] {
    DEST_PORT    = 1'b0,
    DEST_MAILBOX = 1'b1
  } cpn_dest_e;

  typedef struct packed {
    cpn_pkt_type_e    ptype;
    cpn_dest_e        dest;
    logic [LEN_W-1:0] length;
  } cpn_resp_desc_t;

  typedef struct packed {
    cpn_resp_desc_t    desc;
    logic              sop;
    logic              eop;
    logic [WORD_W-1:0] data;
  } cpn_resp_beat_t;

  // ACK or ERROR request from the unit that applied, refused or dropped a packet.
  // busy marks a refusal during a logic BIST run.
  typedef struct packed {
    cpn_pkt_desc_t desc;
    logic          error;
    cpn_cause_e    cause;
    logic          busy;
    logic [15:0]   count_written;
    logic [15:0]   count_skipped;
  } cpn_ack_evt_t;

  // ---------------------------------------------------------------------------
  // Repair word and repair bus
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                  en;
    logic [IO_INDEX_W-1:0] io;
  } cpn_spare_col_t;

  typedef struct packed {
    logic                  en;
    logic [ROW_ADDR_W-1:0] row;
  } cpn_spare_row_t;

  typedef struct packed {
    logic [1:0]                           reserved;
    cpn_spare_row_t [MAX_SPARE_ROWS-1:0]  row;
    cpn_spare_col_t [MAX_SPARE_COLS-1:0]  col;
  } cpn_repair_word_t;

  localparam logic [IO_INDEX_W-1:0] IO_BAD_SPARE = '1;
  localparam logic [ROW_ADDR_W-1:0] ROW_BAD_SPARE = '1;

  typedef enum logic [2:0] {
    RB_LOAD       = 3'd0,
    RB_RESTORE    = 3'd1,
    RB_WRITE      = 3'd2,
    RB_ADD_COLUMN = 3'd3,
    RB_COMMIT     = 3'd4,
    RB_READ       = 3'd5
  } cpn_rb_op_e;

  // Repair-bus writers, granted round robin
  typedef enum logic [2:0] {
    RB_SRC_LOADER   = 3'd0,
    RB_SRC_PACKET   = 3'd1,
    RB_SRC_BIRA     = 3'd2,
    RB_SRC_SOFT     = 3'd3,
    RB_SRC_REGS     = 3'd4
  } cpn_rb_src_e;

  localparam int RB_SOURCES = 5;

  typedef struct packed {
    cpn_rb_op_e             op;
    cpn_rb_src_e            src;
    logic [MACRO_W-1:0]     macro;
    logic [IO_INDEX_W-1:0]  io;
    cpn_repair_word_t       word;
  } cpn_rb_req_t;

  typedef enum logic [1:0] {
    RB_OK          = 2'd0,
    RB_NO_SPARE    = 2'd1,
    RB_ALREADY     = 2'd2,
    RB_NO_MACRO    = 2'd3
  } cpn_rb_status_e;

  typedef struct packed {
    cpn_rb_src_e               src;
    cpn_rb_op_e                op;
    logic [MACRO_W-1:0]        macro;
    cpn_rb_status_e            status;
    logic                      modified;
    logic                      disagree;
    logic [MAX_SPARE_COLS-1:0] pending;
    logic [MAX_SPARE_COLS-1:0] aged;
    cpn_repair_word_t          word;
  } cpn_rb_rsp_t;

  // ---------------------------------------------------------------------------
  // Macro ports
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                     en;
    logic                     we;
    logic [MEM_ADDR_W-1:0]    addr;
    logic [MAX_MEM_WIDTH-1:0] wdata;
  } cpn_mem_req_t;

  typedef struct packed {
    logic                     en;
    logic                     we;
    logic [RAW_ADDR_W-1:0]    addr;
    logic [MAX_RAW_WIDTH-1:0] wdata;
  } cpn_raw_req_t;

  // Functional SECDED correctable error with the logical address and bit
  typedef struct packed {
    logic                  valid;
    logic [MEM_ADDR_W-1:0] addr;
    logic [IO_INDEX_W-1:0] bit_index;
  } cpn_ecc_event_t;

  // ---------------------------------------------------------------------------
  // MBIST broadcast and fail reports
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    BG_SOLID        = 2'd0,
    BG_CHECKERBOARD = 2'd1,
    BG_ROW_STRIPE   = 2'd2,
    BG_COL_STRIPE   = 2'd3
  } cpn_bg_e;

  typedef struct packed {
    logic                  valid;
    logic                  we;
    logic                  re;
    logic [RAW_ADDR_W-1:0] addr;
    cpn_bg_e               bg;
    logic                  polarity;
  } cpn_bist_op_t;

  typedef struct packed {
    logic                     valid;
    logic [ROW_ADDR_W:0]      row;
    logic [3:0]               colsel;
    logic [MAX_RAW_WIDTH-1:0] io_fail;
  } cpn_bist_fail_t;

  // Physical column of one IO at one column select; odd IOs mirrored
  function automatic int unsigned cpn_phys_col(
      input int unsigned io,
      input int unsigned colsel,
      input int unsigned col_mux,
      input bit mirror
  );
    int unsigned select;
    select = (mirror && io[0]) ? (col_mux - 1 - colsel) : colsel;
    return io * col_mux + select;
  endfunction

  // Background value of one physical cell
  function automatic logic cpn_bg_bit(
      input cpn_bg_e bg,
      input logic polarity,
      input logic row_lsb,
      input logic phys_col_lsb
  );
    logic value;
    case (bg)
      BG_SOLID:        value = 1'b0;
      BG_CHECKERBOARD: value = row_lsb ^ phys_col_lsb;
      BG_ROW_STRIPE:   value = row_lsb;
      default:         value = phys_col_lsb;
    endcase
    return value ^ polarity;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  localparam int REG_ADDR_W = 12;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [WORD_W-1:0]     wdata;
  } cpn_reg_req_t;

  typedef struct packed {
    logic              valid;
    logic              error;
    logic [WORD_W-1:0] rdata;
  } cpn_reg_rsp_t;

  // ---------------------------------------------------------------------------
  // Packet path
  // ---------------------------------------------------------------------------

  // ERROR events carry the source's expected sequence number in count_written
  // and the words discarded by a hunt in count_skipped.

  // Request from the dispatcher to the response builder: an ACK or ERROR
  // event, or a STATUS response with the values taken when it was applied
  typedef struct packed {
    logic                 status;
    cpn_ack_evt_t         evt;
    logic [MAX_NODES-1:0] sticky;
    logic [WORD_W-1:0]    status_word;
    logic [WORD_W-1:0]    seq_word;
  } cpn_ctl_req_t;

  // One ingress packet from the framer's header stage to its verdict stage.
  // A packet dropped at its header carries early_cause and has no body in
  // the decoder; hunt asks for an ERROR HEADER ahead of the packet.
  typedef struct packed {
    cpn_pkt_desc_t     desc;
    logic [63:0]       header;
    cpn_cause_e        early_cause;
    logic              hunt;
    logic [15:0]       hunt_count;
  } cpn_frm_info_t;

  // ---------------------------------------------------------------------------
  // Scan network
  // ---------------------------------------------------------------------------

  // Cycles from a capture marker leaving the last node until every host has
  // logged the pattern's last compare
  localparam int NET_LOG_LATENCY = 6;

  // Host log read: item 0 is the host word, 2e+1 and 2e+2 are entry e
  localparam int LOG_ITEM_W = 6;

  typedef enum logic [2:0] {
    NET_IDLE   = 3'd0,
    NET_DATA   = 3'd1,
    NET_MARKER = 3'd2,
    NET_CONFIG = 3'd3,
    NET_LBIST  = 3'd4
  } cpn_net_kind_e;

  // ---------------------------------------------------------------------------
  // Core wrapper
  // ---------------------------------------------------------------------------

  localparam int WIR_W = 4;

  // WIR opcodes; every other opcode decodes as WS_BYPASS
  typedef enum logic [WIR_W-1:0] {
    WS_BYPASS  = 4'h0,
    WS_PRELOAD = 4'h1,
    WS_EXTEST  = 4'h2,
    WS_INTEST  = 4'h3,
    WS_CLAMP   = 4'h4,
    WS_SAFE    = 4'h5,
    WP_EXTEST  = 4'h6,
    WP_INTEST  = 4'h7
  } cpn_wir_e;

  // Cycles of a WIR load at the wrapper serial port: capture, WIR_W shifts, update
  localparam int WIR_LOAD_CYCLES = WIR_W + 2;
  // Idle cycles the root keeps after the end marker of an instruction change
  localparam int WIR_GAP = 8;

  // Sizes of one core wrapper
  typedef struct packed {
    int unsigned inputs;
    int unsigned outputs;
    int unsigned chains;
    int unsigned wbr_chains;
  } cpn_wrapper_cfg_t;

  // Read by the wrapper alone, which the tops do not contain
  /* verilator lint_off UNUSEDPARAM */
  localparam cpn_wrapper_cfg_t CPN_WRAPPER_CFG_DEFAULT = '{
    inputs: 8,
    outputs: 8,
    chains: 2,
    wbr_chains: 2
  };
  /* verilator lint_on UNUSEDPARAM */

  function automatic logic cpn_wir_listed(input logic [WIR_W-1:0] opcode);
    return opcode <= WP_INTEST;
  endfunction

  // Instructions that open an update and capture window
  function automatic logic cpn_wir_test(input logic [WIR_W-1:0] opcode);
    return opcode inside {WS_PRELOAD, WS_EXTEST, WS_INTEST, WP_EXTEST, WP_INTEST};
  endfunction

  // Instructions that carry the WBR between WSI and WSO
  function automatic logic cpn_wir_serial(input logic [WIR_W-1:0] opcode);
    return opcode inside {WS_PRELOAD, WS_EXTEST, WS_INTEST};
  endfunction

  // ---------------------------------------------------------------------------
  // Scan network configuration
  // ---------------------------------------------------------------------------

  // Voted configuration of one node
  typedef struct packed {
    logic [WIR_W-1:0]        instruction;
    logic                    active;
    logic                    compare;
    logic                    compressed;
    logic [1:0]              inputs_log2;
    logic [4:0]              channels_minus1;
    logic [FRAME_W-1:0]      slot_offset;
    logic [SHIFT_W-1:0]      length_minus1;
    logic [3:0]              capture_minus1;
    logic [MAX_CHANNELS-1:0] capture_ce_mask;
  } cpn_node_cfg_t;

  // Data word: frame_pos is the frame position of data bit 0, bits at and
  // above split belong to the next frame, frames_left counts the frames of
  // the pattern after the one holding bit 0
  typedef struct packed {
    logic               first;
    logic               bank;
    logic [SHIFT_W-1:0] frames_left;
    logic [FRAME_W-1:0] frame_pos;
    logic [5:0]         split;
    logic [WORD_W-1:0]  data;
  } cpn_net_data_t;

  // Configuration record, or the end-of-configuration marker when last is set.
  // An end marker with cancel set drops the records of a refused CONFIG.
  typedef struct packed {
    logic              cancel;
    logic              last;
    logic              clear_others;
    logic [NODE_W-1:0] node;
    cpn_node_cfg_t     cfg;
  } cpn_net_config_t;

  localparam int NET_PAYLOAD_W = $bits(cpn_net_config_t);

  // Marker payload: a capture marker carries the pattern number, an abort
  // marker drops the partly sent pattern and opens no capture window
  typedef struct packed {
    logic                 pattern_abort;
    logic [PATTERN_W-1:0] pattern;
  } cpn_net_marker_t;

  // Logic BIST words on the chain. A record takes two words, SEED_MASK then
  // EXPECT, and the run command ends with START (pattern count in word_lo)
  // or CANCEL, which drops the records of a refused packet.
  typedef enum logic [1:0] {
    LBIST_SEED_MASK = 2'd0,
    LBIST_EXPECT    = 2'd1,
    LBIST_START     = 2'd2,
    LBIST_CANCEL    = 2'd3
  } cpn_lbist_op_e;

  typedef struct packed {
    cpn_lbist_op_e     op;
    logic [NODE_W-1:0] node;
    logic [WORD_W-1:0] word_hi;
    logic [WORD_W-1:0] word_lo;
  } cpn_net_lbist_t;

  typedef struct packed {
    cpn_net_kind_e            kind;
    logic [NET_PAYLOAD_W-1:0] payload;
  } cpn_net_bus_t;

  typedef struct packed {
    logic                  valid;
    logic [NODE_W-1:0]     host;
    logic                  bank;
    logic [LOG_ITEM_W-1:0] item;
  } cpn_log_req_t;

  // Lowest host named in a host map, zero for an empty map
  function automatic logic [NODE_W-1:0] cpn_first_set(input logic [MAX_NODES-1:0] vector);
    logic [NODE_W-1:0] index;
    index = '0;
    for (int i = MAX_NODES - 1; i >= 0; i--) begin
      if (vector[i]) index = NODE_W'(i);
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // Logic BIST
  // ---------------------------------------------------------------------------

  // Each constant is read by only some of the logic BIST units
  /* verilator lint_off UNUSEDPARAM */
  localparam int LBIST_PATTERNS_W = 16;
  // Idle cycles before and after every capture window of a run
  localparam int LBIST_IDLE = 2;
  // PRPG x^32 + x^22 + x^2 + x + 1 and MISR x^32 + x^7 + x^5 + x^3 + x^2 + x + 1,
  // both primitive, given without the x^32 term
  localparam logic [31:0] LBIST_PRPG_POLY = 32'h0040_0007;
  localparam logic [31:0] LBIST_MISR_POLY = 32'h0000_00AF;
  // Cycles from a host's busy flag to the root's view of the OR tree
  localparam int NET_BUSY_LATENCY = 3;
  // Host log read items of the kept result
  localparam logic [LOG_ITEM_W-1:0] LOG_ITEM_LBIST_STATUS = 6'd62;
  localparam logic [LOG_ITEM_W-1:0] LOG_ITEM_LBIST_SIGNATURE = 6'd63;
  /* verilator lint_on UNUSEDPARAM */

  // Phase shifter: channel c takes the parity of PRPG bits c, (5c + 3) mod 32
  // and (13c + 17) mod 32
  function automatic logic [31:0] cpn_lbist_taps(input int unsigned channel);
    logic [31:0] taps;
    taps = '0;
    taps[channel%32] = 1'b1;
    taps[(5*channel+3)%32] = 1'b1;
    taps[(13*channel+17)%32] = 1'b1;
    return taps;
  endfunction

  // Kept result of one host, as the LBIST_RESULT entry carries it
  typedef struct packed {
    logic [LBIST_PATTERNS_W-1:0] patterns;
    logic [5:0]                  reserved_hi;
    logic                        aborted;
    logic                        pass;
    logic [1:0]                  reserved_lo;
    logic [NODE_W-1:0]           host;
  } cpn_lbist_status_t;

  // ---------------------------------------------------------------------------
  // Test compression
  // ---------------------------------------------------------------------------

  localparam int COMPACT_OUTPUTS = 8;
  localparam int MAX_COMPRESS_INPUTS = 8;

  // Compactor: row c gives the three outputs that channel c feeds. Rows are
  // listed from channel 31 down to channel 0.
  localparam logic [MAX_CHANNELS-1:0][COMPACT_OUTPUTS-1:0] COMPACTOR_ROWS = {
      8'hA4,
      8'h52,
      8'h29,
      8'h94,
      8'h4A,
      8'h25,
      8'h92,
      8'h49,
      8'h8A,
      8'h45,
      8'hA2,
      8'h51,
      8'hA8,
      8'h54,
      8'h2A,
      8'h15,
      8'h91,
      8'hC8,
      8'h64,
      8'h32,
      8'h19,
      8'h8C,
      8'h46,
      8'h23,
      8'h85,
      8'hC2,
      8'h61,
      8'hB0,
      8'h58,
      8'h2C,
      8'h16,
      8'h0B
  };

  // Warm-up frames of a compressed host, 32 / d
  function automatic logic [5:0] cpn_warmup_frames(input logic [1:0] inputs_log2);
    return 6'd32 >> inputs_log2;
  endfunction

  // Decompressor injection: input i enters stage i * 32 / d
  function automatic logic [WORD_W-1:0] cpn_inject(input logic [MAX_COMPRESS_INPUTS-1:0] inputs,
                                                   input logic [1:0] inputs_log2);
    logic [WORD_W-1:0] vector;
    vector = '0;
    for (int i = 0; i < MAX_COMPRESS_INPUTS; i++) begin
      if (i < (1 << inputs_log2)) vector[i*(32>>inputs_log2)] = inputs[i];
    end
    return vector;
  endfunction

  // Compactor outputs of one sampled scan-out vector
  function automatic logic [COMPACT_OUTPUTS-1:0] cpn_compact(input logic [MAX_CHANNELS-1:0] sample);
    logic [COMPACT_OUTPUTS-1:0] outputs;
    outputs = '0;
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      if (sample[c]) outputs = outputs ^ COMPACTOR_ROWS[c];
    end
    return outputs;
  endfunction

  // ---------------------------------------------------------------------------
  // MBIST
  // ---------------------------------------------------------------------------

  localparam int MARCH_ELEMS = 16;
  localparam int MARCH_OPS = 6;
  localparam int ELEM_INDEX_W = 4;
  localparam int ENGINE_W = 4;
  localparam int ENGINE_MACRO_W = 5;

  typedef enum logic [1:0] {
    MARCH_R0 = 2'd0,
    MARCH_R1 = 2'd1,
    MARCH_W0 = 2'd2,
    MARCH_W1 = 2'd3
  } cpn_march_op_e;

  // One March element as carried in the MBIST packet
  typedef struct packed {
    logic [11:0]                     reserved_hi;
    cpn_march_op_e [MARCH_OPS-1:0]   ops;
    logic                            reserved_lo;
    logic                            polarity;
    cpn_bg_e                         bg;
    logic [2:0]                      ops_minus1;
    logic                            down;
  } cpn_march_elem_t;

  // Command word (word 0) of an MBIST packet
  typedef struct packed {
    logic [7:0]              reserved;
    logic [ELEM_INDEX_W-1:0] elements_minus1;
    logic                    load;
    logic                    apply;
    logic                    repaired;
    logic                    serial;
    logic [15:0]             engine_mask;
  } cpn_mbist_head_t;

  // An MBIST packet carries two words, or three plus one per element with
  // load set. Takes the first beat of the packet, of which only the length,
  // the empty flag and the load fields of the command are read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic cpn_mbist_length_ok(input cpn_pkt_beat_t beat);
    cpn_mbist_head_t head;
    head = cpn_mbist_head_t'(beat.data);
    return !beat.empty && beat.desc.length ==
        (head.load ? LEN_W'(head.elements_minus1) + LEN_W'(3) : LEN_W'(2));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Run command of one engine
  typedef struct packed {
    logic                         serial;
    logic                         repaired;
    logic                         apply;
    logic [MACROS_PER_ENGINE-1:0] macro_mask;
  } cpn_mbist_cmd_t;

  // Outcome of the analyzer for one macro
  typedef struct packed {
    logic             failed;
    logic             repairable;
    logic             overflow;
    logic             applied;
    cpn_repair_word_t word;
  } cpn_bira_result_t;

  // One MBIST_RESULT packet from an engine
  typedef struct packed {
    logic [ENGINE_W-1:0]          engine;
    logic                         serial;
    logic                         repaired;
    logic                         apply;
    logic                         last;
    logic [MACRO_W-1:0]           macro;
    logic                         analyzed;
    logic                         repairable;
    logic                         applied;
    logic                         overflow;
    logic [MACROS_PER_ENGINE-1:0] fail;
    cpn_repair_word_t             word;
  } cpn_mbist_report_t;

  // ---------------------------------------------------------------------------
  // Registers, TAP and mailbox
  // ---------------------------------------------------------------------------

  // Mailbox word and packet counts
  localparam int MBX_LEVEL_W = $clog2(MAILBOX_WORDS) + 1;
  localparam int MBX_PACKETS_W = 8;

endpackage
