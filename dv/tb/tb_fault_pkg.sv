// Interconnect faults of the wrapped core models

package tb_fault_pkg;

  localparam int TB_NET_FAULTS = 4;

  typedef enum logic [1:0] {
    FAULT_STUCK_0 = 2'd0,
    FAULT_STUCK_1 = 2'd1,
    FAULT_BRIDGE  = 2'd2
  } tb_fault_kind_e;

  // One fault as the harness packs it into an int, valid in bit 31
  typedef struct packed {
    logic           valid;
    logic [10:0]    unused;
    tb_fault_kind_e kind;
    logic [5:0]     node;
    logic [2:0]     bit_index;
    logic [5:0]     node2;
    logic [2:0]     bit2;
  } tb_net_fault_t;

endpackage
