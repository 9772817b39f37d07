// Soft repair from ECC events

module cpn_soft_repair
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT,
    localparam int M = int'(CFG.num_macros),
    localparam int EVENT_COL_W = 16,
    localparam int COL_W = 12,
    localparam int LOST_SUM_W = MACRO_W + 1
) (
    input  logic                          clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [            7:0] threshold,
    input  logic                          clear,
    input  logic                          enable,
    input  logic                          ecc_valid      [M],
    input  logic        [EVENT_COL_W-1:0] ecc_col        [M],
    output logic                          ecc_ready      [M],
    input  logic                          ecc_lost       [M],
    output logic                          rb_valid,
    input  logic                          rb_ready,
    output cpn_rb_req_t                   rb_req,
    input  logic                          rb_rsp_valid,
    input  cpn_rb_rsp_t                   rb_rsp,
    output logic                          event_taken,
    output logic                          event_dropped,
    output logic        [ LOST_SUM_W-1:0] lost_count,
    output logic                          answer_ok,
    output logic                          answer_already,
    output logic                          answer_no_spare,
    output logic        [    MACRO_W-1:0] answer_macro,
    output logic        [      COL_W-1:0] answer_col
);

  // Collector tree of eight-input stages
  localparam int FANOUT = 8;
  localparam int GRANT_W = 3;
  localparam int LEVELS = (M <= FANOUT) ? 1 : (M <= FANOUT * FANOUT) ? 2 : 3;

  // Counter table and queues
  localparam int ENTRIES = 16;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  // An answer comes back exactly 2 * LEVELS + 1 cycles after its grant, so no
  // more ADD_COLUMNs wait for one. The queue holds one more, because it takes
  // no push while full even in the cycle an answer leaves it.
  localparam int SENT_BOUND = 2 * LEVELS + 1;
  localparam int SENT_DEPTH = SENT_BOUND + 1;
  localparam int SENT_COUNT_W = $clog2(SENT_DEPTH + 1);
  localparam int COUNT_W = 8;

  typedef struct packed {
    logic [MACRO_W-1:0] macro;
    logic [COL_W-1:0]   col;
  } column_t;

  function automatic int level_nodes(input int level);
    int span;
    span = FANOUT ** level;
    return (M + span - 1) / span;
  endfunction

  // Inputs of stage n of a level; the last stage of a level may have fewer
  function automatic int child_count(input int level, input int n);
    int left;
    left = level_nodes(level - 1) - n * FANOUT;
    return (left < FANOUT) ? left : FANOUT;
  endfunction

  // Column mux of a macro as a shift, from the configuration
  function automatic logic [2:0] mux_shift(input logic [MACRO_W-1:0] macro);
    logic [2:0] shift;
    shift = 3'd2;
    for (int m = 0; m < M; m++) begin
      if (macro == MACRO_W'(m)) shift = 3'($clog2(cpn_macro_geom(CFG, m).col_mux));
    end
    return shift;
  endfunction

  // Rotating pick of the first valid input after the last one granted
  function automatic logic [GRANT_W-1:0] next_grant(input logic [FANOUT-1:0] valid,
                                                    input logic [GRANT_W-1:0] last);
    logic [GRANT_W-1:0] pick;
    logic [GRANT_W-1:0] index;
    logic found;
    pick  = last;
    found = 1'b0;
    for (int step = 1; step <= FANOUT; step++) begin
      index = last + GRANT_W'(step);
      if (!found && valid[index]) begin
        found = 1'b1;
        pick  = index;
      end
    end
    return pick;
  endfunction

  // Stage registers; level 0 is the wrappers
  logic                        slot_valid  [LEVELS+1] [M];
  column_t                     slot        [LEVELS+1] [M];
  // Split per element, since each stage reads its own take and drives its children's
  logic                        slot_take   [LEVELS+1] [M]  /* verilator split_var */;

  // Table
  logic                        table_take;
  column_t                     incoming;
  logic    [      ENTRIES-1:0] entry_valid;
  column_t                     entry       [ ENTRIES];
  logic    [      COUNT_W-1:0] entry_count [ ENTRIES];
  logic    [      ENTRIES-1:0] entry_hit;
  logic    [      ENTRIES-1:0] entry_reach;
  logic    [      ENTRIES-1:0] entry_free;
  logic    [      ENTRIES-1:0] first_free;
  logic                        counting;
  logic                        table_full;
  logic                        reached;
  logic                        dropping;

  // ADD_COLUMN queue and the requests in flight
  logic                        queue_push;
  logic                        queue_ready;
  logic                        queue_valid;
  column_t                     queue_head;
  logic    [QUEUE_COUNT_W-1:0] queue_count;
  logic                        granted;
  logic                        sent_ready;
  logic                        sent_valid;
  column_t                     sent_head;
  logic    [ SENT_COUNT_W-1:0] sent_count;
  logic                        answer;

  // Lost-event sums, one tree level per stage
  logic    [   LOST_SUM_W-1:0] lost_sum    [LEVELS+1] [M];

  for (genvar m = 0; m < M; m++) begin : g_leaf
    assign slot_valid[0][m] = ecc_valid[m];
    assign slot[0][m] = '{macro: MACRO_W'(m), col: ecc_col[m][COL_W-1:0]};
    assign ecc_ready[m] = slot_take[0][m];
    assign lost_sum[0][m] = LOST_SUM_W'(ecc_lost[m]);

    // Physical columns fit in twelve bits
    logic unused_col;
    assign unused_col = ^ecc_col[m][EVENT_COL_W-1:COL_W];
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    for (genvar n = 0; n < M; n++) begin : g_node
      if (n < level_nodes(level)) begin : g_used
        localparam int CHILDREN = child_count(level, n);

        logic    [    FANOUT-1:0] child_valid;
        logic    [   GRANT_W-1:0] last_grant;
        logic    [   GRANT_W-1:0] grant;
        logic                     accept;
        column_t                  picked;
        logic    [LOST_SUM_W-1:0] lost_total;

        // Take one child whenever the stage register is free or being emptied
        assign accept = !slot_valid[level][n] || slot_take[level][n];

        always_comb begin
          child_valid = '0;
          for (int c = 0; c < CHILDREN; c++) child_valid[c] = slot_valid[level-1][n*FANOUT+c];
        end

        assign grant = next_grant(child_valid, last_grant);

        always_comb begin
          picked = '0;
          for (int c = 0; c < CHILDREN; c++) begin
            if (grant == GRANT_W'(c)) picked = slot[level-1][n*FANOUT+c];
          end
        end

        logic [FANOUT-1:0] child_take;

        always_comb begin
          child_take = '0;
          for (int c = 0; c < CHILDREN; c++) begin
            child_take[c] = accept && child_valid[c] && grant == GRANT_W'(c);
          end
        end

        for (genvar c = 0; c < CHILDREN; c++) begin : g_take
          assign slot_take[level-1][n*FANOUT+c] = child_take[c];
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            slot_valid[level][n] <= 1'b0;
            slot[level][n] <= '0;
            last_grant <= GRANT_W'(FANOUT - 1);
          end else if (accept) begin
            slot_valid[level][n] <= child_valid != '0;
            if (child_valid != '0) begin
              slot[level][n] <= picked;
              last_grant <= grant;
            end
          end
        end

        // Add up the losses of the children
        always_comb begin
          lost_total = '0;
          for (int c = 0; c < CHILDREN; c++) begin
            lost_total = lost_total + lost_sum[level-1][n*FANOUT+c];
          end
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) lost_sum[level][n] <= '0;
          else lost_sum[level][n] <= lost_total;
        end

        // A held event stays until its parent takes it. The checks compare
        // registered copies, since the take comes from the stages above.
        logic held_valid;
        logic held_take;
        column_t held;
        logic was_held;
        logic was_taking;
        column_t held_before;

        assign held_valid = slot_valid[level][n];
        assign held_take = slot_take[level][n];
        assign held = slot[level][n];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            was_held <= 1'b0;
            was_taking <= 1'b0;
            held_before <= '0;
          end else begin
            was_held <= held_valid && !held_take;
            was_taking <= child_take != '0;
            held_before <= held;
          end
        end

        assert property (@(posedge clk) disable iff (!rst_n) was_held |->
            held_valid && held == held_before)
        else $error("cpn_soft_repair: stage %0d.%0d lost its event", level, n);
        assert property (@(posedge clk) disable iff (!rst_n) was_taking |-> held_valid)
        else $error("cpn_soft_repair: stage %0d.%0d dropped the event it took", level, n);
        assert property (@(posedge clk) disable iff (!rst_n) $onehot0(child_take))
        else $error("cpn_soft_repair: stage %0d.%0d took two events in one cycle", level, n);
      end else begin : g_unused
        assign slot_valid[level][n] = 1'b0;
        assign slot[level][n] = '0;
        assign lost_sum[level][n] = '0;
      end
    end
  end

  // Stages above the top and slots no parent reads
  for (genvar level = 0; level < LEVELS; level++) begin : g_untaken
    for (genvar n = level_nodes(level); n < M; n++) begin : g_node
      assign slot_take[level][n] = 1'b0;
    end
  end

  for (genvar n = 1; n < M; n++) begin : g_top_unused
    assign slot_take[LEVELS][n] = 1'b0;
  end

  // Take an event whenever the ADD_COLUMN queue has room for what it may cause
  assign table_take = slot_valid[LEVELS][0] && queue_count != QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign slot_take[LEVELS][0] = table_take;
  assign incoming = slot[LEVELS][0];
  assign lost_count = lost_sum[LEVELS][0];

  // Look the column up in every entry at once
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_hit[i]   = entry_valid[i] && entry[i] == incoming;
      entry_reach[i] = entry_hit[i] && 9'(entry_count[i]) + 9'd1 >= 9'(threshold);
      entry_free[i]  = !entry_valid[i];
    end
  end

  always_comb begin
    first_free = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (entry_free[i]) first_free = ENTRIES'(1) << i;
    end
  end

  // Events before a clean image is applied meet unrepaired words, so they are only counted
  assign counting = table_take && threshold != '0 && enable;
  assign table_full = entry_free == '0;
  assign reached = counting && (entry_hit != '0 ? entry_reach != '0 :
      !table_full && threshold == 8'd1);
  assign dropping = counting && entry_hit == '0 && table_full;
  assign queue_push = reached;

  // Count, allocate or age the entries; the scrub's clear frees them all
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        entry[i] <= '0;
        entry_count[i] <= '0;
      end
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (counting && entry_hit[i]) begin
          if (entry_reach[i]) entry_valid[i] <= 1'b0;
          else entry_count[i] <= entry_count[i] + 1'b1;
        end else if (counting && entry_hit == '0 && first_free[i] && threshold != 8'd1) begin
          entry_valid[i] <= 1'b1;
          entry[i] <= incoming;
          entry_count[i] <= COUNT_W'(1);
        end else if (dropping) begin
          entry_count[i] <= entry_count[i] - 1'b1;
          if (entry_count[i] == COUNT_W'(1)) entry_valid[i] <= 1'b0;
        end
        if (clear) entry_valid[i] <= 1'b0;
      end
    end
  end

  cpn_fifo #(
      .T(column_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(queue_push),
      .in_ready(queue_ready),
      .in_data(incoming),
      .out_valid(queue_valid),
      .out_ready(rb_ready),
      .out_data(queue_head),
      .count(queue_count)
  );

  // Offer the queue head for the IO that holds the column
  assign rb_valid = queue_valid;

  always_comb begin
    rb_req = '0;
    rb_req.op = RB_ADD_COLUMN;
    rb_req.src = RB_SRC_SOFT;
    rb_req.macro = queue_head.macro;
    rb_req.io = IO_INDEX_W'(queue_head.col >> mux_shift(queue_head.macro));
  end

  // Keep the column of every granted request for its answer
  assign granted = rb_valid && rb_ready;
  assign answer  = rb_rsp_valid && rb_rsp.src == RB_SRC_SOFT && rb_rsp.op == RB_ADD_COLUMN;

  cpn_fifo #(
      .T(column_t),
      .DEPTH(SENT_DEPTH)
  ) u_sent (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(granted),
      .in_ready(sent_ready),
      .in_data(queue_head),
      .out_valid(sent_valid),
      .out_ready(answer),
      .out_data(sent_head),
      .count(sent_count)
  );

  // Report events and answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_taken <= 1'b0;
      event_dropped <= 1'b0;
      answer_ok <= 1'b0;
      answer_already <= 1'b0;
      answer_no_spare <= 1'b0;
      answer_macro <= '0;
      answer_col <= '0;
    end else begin
      event_taken <= table_take;
      event_dropped <= dropping;
      answer_ok <= answer && rb_rsp.status == RB_OK;
      answer_already <= answer && rb_rsp.status == RB_ALREADY;
      answer_no_spare <= answer && rb_rsp.status == RB_NO_SPARE;
      if (answer && rb_rsp.status == RB_NO_SPARE) begin
        answer_macro <= sent_head.macro;
        answer_col   <= sent_head.col;
      end
    end
  end

  // Response fields soft repair has no use for
  logic unused;
  assign unused = ^{rb_rsp.modified, rb_rsp.disagree, rb_rsp.pending, rb_rsp.aged, rb_rsp.word,
                    sent_count};

  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid && !rb_ready |=>
      rb_valid && $stable(
      rb_req
  ))
  else $error("cpn_soft_repair: ADD_COLUMN withdrawn or changed");
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_ready)
  else $error("cpn_soft_repair: ADD_COLUMN queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) granted |-> sent_ready)
  else $error("cpn_soft_repair: more ADD_COLUMNs in flight than the bus latency allows");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sent_count) <= SENT_BOUND)
  else $error("cpn_soft_repair: ADD_COLUMN waits longer than the bus latency");
  assert property (@(posedge clk) disable iff (!rst_n) answer |->
      sent_valid && rb_rsp.macro == sent_head.macro)
  else $error("cpn_soft_repair: answer without its ADD_COLUMN");
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> rb_rsp.status != RB_NO_MACRO)
  else $error("cpn_soft_repair: ADD_COLUMN for a missing macro");

  // Table invariants
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_hit))
  else $error("cpn_soft_repair: column held by two entries");
  assert property (@(posedge clk) disable iff (!rst_n) counting && entry_hit != '0 |-> !dropping)
  else $error("cpn_soft_repair: hit counted as dropped");

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry_check
    assert property (@(posedge clk) disable iff (!rst_n) entry_valid[i] |-> entry_count[i] != '0)
    else $error("cpn_soft_repair: entry %0d held with a zero count", i);
  end

  for (genvar m = 0; m < M; m++) begin : g_leaf_check
    assert property (@(posedge clk) disable iff (!rst_n) ecc_ready[m] |-> ecc_valid[m])
    else $error("cpn_soft_repair: wrapper %0d taken without an event", m);
  end

endmodule
