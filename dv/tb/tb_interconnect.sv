// Interconnect of the wrapped core models

module tb_interconnect
  import cpn_pkg::*;
#(
    parameter int NODES = 4,
    parameter logic [MAX_NODES-1:0] WRAPPED = '0,
    parameter int INPUTS = 8,
    parameter int OUTPUTS = 5,
    parameter int DRIVEN = 5,
    parameter int UPSTREAM = 3,
    parameter int FAULTS = 4
) (
    input  logic [OUTPUTS-1:0] func_out  [ NODES],
    input  logic [ DRIVEN-1:0] driver,
    input  tb_fault_pkg::tb_net_fault_t fault[FAULTS],
    output logic [ INPUTS-1:0] func_in   [ NODES]
);
  import tb_fault_pkg::*;

  // Wrapped nodes in chain order, and the place of every node among them
  function automatic int wrapped_count();
    int count = 0;
    for (int k = 0; k < NODES; k++) if (WRAPPED[k]) count++;
    return count;
  endfunction

  localparam int COUNT = wrapped_count();
  localparam int SLOTS = COUNT > 0 ? COUNT : 1;

  typedef int order_t[SLOTS];

  function automatic order_t wrapped_order();
    order_t order;
    int j = 0;
    for (int k = 0; k < SLOTS; k++) order[k] = 0;
    for (int k = 0; k < NODES; k++) begin
      if (WRAPPED[k]) begin
        order[j] = k;
        j++;
      end
    end
    return order;
  endfunction

  localparam order_t ORDER = wrapped_order();

  // Faulty value of every net: stuck-at first, then every bridge joins its two nets
  logic [OUTPUTS-1:0] net[NODES];

  function automatic logic in_fault(input tb_net_fault_t item, input int node, input int index,
                                    input logic second);
    if (second) return int'(item.node2) == node && int'(item.bit2) == index;
    return int'(item.node) == node && int'(item.bit_index) == index;
  endfunction

  always_comb begin
    logic [OUTPUTS-1:0] driven[NODES];
    logic [OUTPUTS-1:0] joined[NODES];

    // Apply the stuck-at faults
    for (int k = 0; k < NODES; k++) begin
      driven[k] = WRAPPED[k] ? func_out[k] : '0;
      for (int b = 0; b < OUTPUTS; b++) begin
        for (int f = 0; f < FAULTS; f++) begin
          if (fault[f].valid && fault[f].kind != FAULT_BRIDGE && in_fault(fault[f], k, b, 1'b0))
            driven[k][b] = fault[f].kind == FAULT_STUCK_1;
        end
      end
    end

    // AND the nets of every bridge, as often as there are faults so chains of bridges close
    joined = driven;
    for (int round = 0; round < FAULTS; round++) begin
      for (int f = 0; f < FAULTS; f++) begin
        if (fault[f].valid && fault[f].kind == FAULT_BRIDGE) begin
          logic value;
          value = joined[fault[f].node][fault[f].bit_index] & joined[fault[f].node2][fault[f].bit2];
          joined[fault[f].node][fault[f].bit_index] = value;
          joined[fault[f].node2][fault[f].bit2] = value;
        end
      end
    end
    net = joined;
  end

  // Downstream inputs from the node before, upstream inputs from the node after
  always_comb begin
    for (int k = 0; k < NODES; k++) func_in[k] = '0;
    for (int j = 0; j < COUNT; j++) begin
      if (j == 0) func_in[ORDER[j]][DRIVEN-1:0] = driver;
      else func_in[ORDER[j]][DRIVEN-1:0] = net[ORDER[j-1]][DRIVEN-1:0];
      if (j < COUNT - 1) func_in[ORDER[j]][INPUTS-1:DRIVEN] = net[ORDER[j+1]][UPSTREAM-1:0];
      else func_in[ORDER[j]][INPUTS-1:DRIVEN] = net[ORDER[0]][UPSTREAM-1:0];
    end
  end

  initial begin
    assert (DRIVEN + UPSTREAM == INPUTS && DRIVEN <= OUTPUTS && UPSTREAM <= OUTPUTS)
    else $fatal(1, "tb_interconnect: inputs do not match the outputs that feed them");
  end

endmodule
