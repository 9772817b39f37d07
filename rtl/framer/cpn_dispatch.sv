// Dispatcher of committed packets

module cpn_dispatch
  import cpn_pkg::*;
#(
    parameter cpn_cfg_t CFG = CPN_CFG_DEFAULT
) (
    input  logic                          clk,
    // Assertions read the reset in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Committed packets
    input  logic                          in_valid,
    output logic                          in_ready,
    input  cpn_pkt_beat_t                 in_beat,
    // Scan network
    output logic                          net_valid,
    input  logic                          net_ready,
    output cpn_pkt_beat_t                 net_beat,
    // Repair writer
    output logic                          repair_valid,
    input  logic                          repair_ready,
    output cpn_pkt_beat_t                 repair_beat,
    // MBIST
    output logic                          mbist_valid,
    input  logic                          mbist_ready,
    output cpn_pkt_beat_t                 mbist_beat,
    // Network state and ownership
    input  cpn_src_e                      net_owner,
    output logic                          abort_pattern,
    input  logic                          net_partial,
    input  logic                          net_any_active,
    input  logic                          net_drained,
    input  logic                          net_lbist_run,
    input  logic                          lbist_refuse,
    input  logic                          config_refuse,
    input  logic          [MAX_NODES-1:0] sticky_fail,
    output logic                          sticky_clear,
    // Logic BIST result read
    output logic                          lbist_read_valid,
    input  logic                          lbist_read_ready,
    output cpn_dest_e                     lbist_read_dest,
    // Values for STATUS and ERROR
    input  logic          [   WORD_W-1:0] status_word,
    input  logic          [    SEQ_W-1:0] expected_port,
    input  logic          [    SEQ_W-1:0] expected_mailbox,
    // Requests to the response builder
    output logic                          req_valid,
    input  logic                          req_ready,
    output cpn_ctl_req_t                  req,
    output logic                          refused
);

  localparam int unsigned SETTLE = 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);
  localparam int unsigned LBIST_RECORD_WORDS = 3;
  localparam int unsigned LBIST_MIN_WORDS = 2 * LBIST_RECORD_WORDS;

  // CONTROL word 0 bits
  localparam int CONTROL_STATUS_BIT = 0;
  localparam int CONTROL_CLEAR_BIT = 1;
  localparam int CONTROL_READ_BIT = 2;
  localparam int CONTROL_BITS = 3;

  typedef enum logic [2:0] {
    ROUTE_NET,
    ROUTE_REPAIR,
    ROUTE_MBIST,
    ROUTE_CONTROL,
    ROUTE_REFUSE
  } route_e;

  // Check what the first beat of an LBIST shows. The root checks the map,
  // the seeds and the exact length itself.
  function automatic logic lbist_head_ok(input logic empty,
                                         input logic [LBIST_PATTERNS_W-1:0] patterns,
                                         input logic [LEN_W-1:0] length);
    return !empty && patterns != '0 && length >= LEN_W'(LBIST_MIN_WORDS) &&
        cpn_mod3(length) == 2'd0;
  endfunction

  logic                            in_packet;
  logic                            decided;
  route_e                          route_held;
  route_e                          route;
  logic                            run_held;
  logic                            run_seen;
  logic                            control_done;
  logic                            read_done;
  logic         [CONTROL_BITS-1:0] control_bits_held;
  logic         [    SETTLE_W-1:0] net_quiet;

  // Request slot toward the response builder
  logic                            slot_free;
  logic                            event_push;
  cpn_ctl_req_t                    event_req;
  logic                            status_push;

  logic                            take;
  logic                            take_eop;
  logic                            needs_slot;
  logic                            event_due;
  logic                            is_lbist;
  logic                            lbist_refused;
  logic                            is_config;
  logic                            config_refused;
  logic                            root_refused;
  logic                            lbist_first_ok;
  logic                            owner_ok;
  logic                            owner_switch;
  logic                            owner_pending;
  logic                            head_valid;
  cpn_src_e                        owner_applied;
  logic         [CONTROL_BITS-1:0] control_bits;
  logic                            control_status;
  logic                            control_clear;
  logic                            control_read;
  logic                            control_refused;
  logic                            control_head;
  logic                            control_go;
  logic                            control_step;
  logic                            control_finished;
  logic                            control_ready;

  // Route the head packet when its first beat shows up, and keep that route
  // while the packet waits, so a later change of owner or network state
  // cannot withdraw a beat already offered
  assign owner_ok = in_beat.desc.src == owner_applied;

  // Apply a new network owner between packets, in a cycle that offers no
  // beat, and end a pattern or a logic BIST run of the old owner. Keep a
  // change seen inside a packet, because a later write can restore the level.
  assign owner_switch = (owner_pending || net_owner != owner_applied) && !in_packet && !decided;
  assign head_valid = in_valid && !owner_switch;
  assign abort_pattern = owner_switch && (net_partial || net_lbist_run);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_applied <= SRC_PORT;
      owner_pending <= 1'b0;
    end else begin
      if (owner_switch) owner_applied <= net_owner;
      owner_pending <= (owner_pending || net_owner != owner_applied) && !owner_switch;
    end
  end

  assign lbist_first_ok = lbist_head_ok(
      in_beat.empty, in_beat.data[LBIST_PATTERNS_W-1:0], in_beat.desc.length
  );

  // A packet is judged under the run state of the cycle it was routed in
  always_comb begin
    if (in_packet || decided) begin
      route = route_held;
      run_seen = run_held;
    end else begin
      run_seen = net_lbist_run;
      case (in_beat.desc.ptype)
        PKT_STREAM: begin
          route = (!owner_ok || !net_any_active || net_lbist_run) ? ROUTE_REFUSE : ROUTE_NET;
        end
        PKT_CONFIG: begin
          route = (!owner_ok || net_partial || net_lbist_run) ? ROUTE_REFUSE : ROUTE_NET;
        end
        PKT_LBIST: begin
          route = (!owner_ok || net_partial || net_lbist_run || !lbist_first_ok) ? ROUTE_REFUSE :
              ROUTE_NET;
        end
        PKT_REPAIR: route = ROUTE_REPAIR;
        PKT_MBIST: route = ROUTE_MBIST;
        PKT_CONTROL: route = ROUTE_CONTROL;
        default: route = ROUTE_REFUSE;
      endcase
    end
  end

  assign slot_free = !req_valid || req_ready;

  // Take the CONTROL bits from the first beat and hold them to the last
  assign control_bits = in_beat.sop ? (in_beat.empty ? '0 : in_beat.data[CONTROL_BITS-1:0]) :
      control_bits_held;
  assign control_status = control_bits[CONTROL_STATUS_BIT];
  assign control_clear = control_bits[CONTROL_CLEAR_BIT];
  assign control_read = control_bits[CONTROL_READ_BIT];
  assign control_refused = run_seen && (control_clear || control_read);

  // An LBIST or CONFIG that reached the root is refused there when its records break a rule
  assign is_lbist = in_beat.desc.ptype == PKT_LBIST;
  assign is_config = in_beat.desc.ptype == PKT_CONFIG;
  assign lbist_refused = route == ROUTE_NET && is_lbist && lbist_refuse;
  assign config_refused = route == ROUTE_NET && is_config && config_refuse;
  assign root_refused = lbist_refused || config_refused;

  // Decide which beats move and whether the last one sends an event. The last
  // beat of an LBIST or CONFIG always waits for a free slot, so its offer to
  // the root never depends on the root's answer.
  always_comb begin
    needs_slot = 1'b0;
    event_due  = 1'b0;
    if (in_beat.eop) begin
      case (route)
        ROUTE_NET: begin
          needs_slot = in_beat.desc.ack_req || is_lbist || is_config;
          event_due  = in_beat.desc.ack_req || root_refused;
        end
        ROUTE_CONTROL: begin
          needs_slot = in_beat.desc.ack_req || control_refused;
          event_due  = needs_slot;
        end
        ROUTE_REFUSE: begin
          needs_slot = 1'b1;
          event_due  = 1'b1;
        end
        default: ;
      endcase
    end
  end

  assign net_beat = in_beat;
  assign repair_beat = in_beat;
  assign mbist_beat = in_beat;
  assign net_valid = head_valid && route == ROUTE_NET && (!needs_slot || slot_free);
  assign repair_valid = head_valid && route == ROUTE_REPAIR;
  assign mbist_valid = head_valid && route == ROUTE_MBIST;

  // CONTROL runs once the network has settled and drained, or at once during
  // a logic BIST run, which can last seconds
  assign control_ready = net_drained && net_quiet == SETTLE_W'(SETTLE);
  assign control_head = head_valid && route == ROUTE_CONTROL && in_beat.sop;
  assign control_go = run_seen || control_ready;

  // Take the status snapshot and clear the sticky fails in one step
  assign control_step = control_head && !control_done && control_go &&
      (!control_status || slot_free);
  assign status_push = control_step && control_status;
  assign sticky_clear = control_step && control_clear && !run_seen;

  // Read the kept logic BIST results after the clear
  assign lbist_read_valid = control_head && control_done && control_read && !run_seen && !read_done;
  assign lbist_read_dest = cpn_dest_e'(in_beat.desc.src);
  assign control_finished = control_done && (!control_read || run_seen || read_done);

  always_comb begin
    if (owner_switch) in_ready = 1'b0;
    else
      case (route)
        ROUTE_NET: in_ready = net_ready && (!needs_slot || slot_free);
        ROUTE_REPAIR: in_ready = repair_ready;
        ROUTE_MBIST: in_ready = mbist_ready;
        ROUTE_CONTROL: begin
          if (in_beat.sop && !control_finished) in_ready = 1'b0;
          else in_ready = !needs_slot || slot_free;
        end
        default: in_ready = !needs_slot || slot_free;
      endcase
  end

  assign take = head_valid && in_ready;
  assign take_eop = take && in_beat.eop;
  assign event_push = take_eop && event_due;

  always_comb begin
    event_req = '0;
    event_req.evt.desc = in_beat.desc;
    if (route == ROUTE_REFUSE || root_refused || route == ROUTE_CONTROL && control_refused) begin
      event_req.evt.error = 1'b1;
      event_req.evt.cause = CAUSE_REFUSED;
      event_req.evt.busy = run_seen;
      event_req.evt.count_written = (in_beat.desc.src == SRC_MAILBOX) ? expected_mailbox :
          expected_port;
    end
  end

  // Packet state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      decided <= 1'b0;
      route_held <= ROUTE_NET;
      run_held <= 1'b0;
      control_done <= 1'b0;
      read_done <= 1'b0;
      control_bits_held <= '0;
    end else begin
      if (take) begin
        in_packet <= !in_beat.eop;
        decided <= 1'b0;
        route_held <= route;
        run_held <= run_seen;
      end else if (head_valid && !in_packet) begin
        decided <= 1'b1;
        route_held <= route;
        run_held <= run_seen;
      end
      if (take && in_beat.sop) control_bits_held <= control_bits;
      if (take_eop) control_done <= 1'b0;
      else if (control_step) control_done <= 1'b1;
      if (take_eop) read_done <= 1'b0;
      else if (lbist_read_valid && lbist_read_ready) read_done <= 1'b1;
    end
  end

  // Let the network state settle after the last beat it took
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) net_quiet <= '0;
    else if (net_valid && net_ready) net_quiet <= '0;
    else if (net_quiet != SETTLE_W'(SETTLE)) net_quiet <= net_quiet + SETTLE_W'(1);
  end

  // Hold one request for the response builder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req <= '0;
    end else begin
      if (status_push) begin
        req_valid <= 1'b1;
        req <= '{
            status: 1'b1,
            evt: '{
                desc: in_beat.desc,
                error: 1'b0,
                cause: CAUSE_NONE,
                busy: 1'b0,
                count_written: '0,
                count_skipped: '0
            },
            sticky: sticky_fail,
            status_word: status_word,
            seq_word: {expected_mailbox, expected_port}
        };
      end else if (event_push) begin
        req_valid <= 1'b1;
        req <= event_req;
      end else if (req_ready) begin
        req_valid <= 1'b0;
      end
    end
  end

  // MBIST length check
  logic mbist_head_length_ok;
  logic mbist_length_ok_held;
  logic mbist_length_ok;

  // The MBIST unit answers a packet of the wrong length with ERROR REFUSED
  // itself, so apply its length rule here as well to count it with the refusals
  assign mbist_head_length_ok = cpn_mbist_length_ok(in_beat);
  assign mbist_length_ok = in_beat.sop ? mbist_head_length_ok : mbist_length_ok_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mbist_length_ok_held <= 1'b0;
    else if (take && in_beat.sop) mbist_length_ok_held <= mbist_head_length_ok;
  end

  // Pulse the refusal count at the last beat of a refused packet
  assign refused = take_eop && (route == ROUTE_REFUSE || root_refused ||
      route == ROUTE_CONTROL && control_refused || route == ROUTE_MBIST && !mbist_length_ok);

  // verilator lint_off UNUSEDPARAM
  localparam cpn_cfg_t UNUSED_CFG = CFG;
  // verilator lint_on UNUSEDPARAM

  assert property (@(posedge clk) disable iff (!rst_n) abort_pattern |-> !net_valid)
  else $error("cpn_dispatch: pattern abort together with a network beat");
  assert property (@(posedge clk) disable iff (!rst_n)
      net_owner != owner_applied && !owner_switch |=> owner_pending || owner_switch)
  else $error("cpn_dispatch: owner change lost inside a packet");
  assert property (@(posedge clk) disable iff (!rst_n)
      owner_pending && in_valid && in_beat.sop && !decided |-> !in_ready)
  else $error("cpn_dispatch: packet started before a kept owner change");
  assert property (@(posedge clk) disable iff (!rst_n) !(status_push && event_push))
  else $error("cpn_dispatch: two requests in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) (status_push || event_push) |-> slot_free)
  else $error("cpn_dispatch: request slot overwritten");
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid)
  else $error("cpn_dispatch: request valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) net_valid && !net_ready |=> net_valid)
  else $error("cpn_dispatch: network valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) repair_valid && !repair_ready |=> repair_valid)
  else $error("cpn_dispatch: repair valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) mbist_valid && !mbist_ready |=> mbist_valid)
  else $error("cpn_dispatch: MBIST valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid)
  else $error("cpn_dispatch: input valid dropped while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_beat.sop |-> !in_packet)
  else $error("cpn_dispatch: packet start inside a packet");
  assert property (@(posedge clk) disable iff (!rst_n)
      take_eop && route == ROUTE_MBIST && in_beat.sop |-> refused)
  else $error("cpn_dispatch: MBIST packet of one beat not counted as refused");
  assert property (@(posedge clk) disable iff (!rst_n)
      lbist_read_valid && !lbist_read_ready |=> lbist_read_valid && $stable(
      lbist_read_dest
  ))
  else $error("cpn_dispatch: result read dropped or changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) lbist_read_valid |-> !sticky_clear)
  else $error("cpn_dispatch: result read together with the sticky-fail clear");
  assert property (@(posedge clk) disable iff (!rst_n)
      net_valid && route == ROUTE_NET && in_beat.eop && (is_lbist || is_config) |-> slot_free)
  else $error("cpn_dispatch: last LBIST or CONFIG beat offered without a free request slot");
  assert property (@(posedge clk) disable iff (!rst_n) refused && is_config && route == ROUTE_NET
      |-> event_push && event_req.evt.cause == CAUSE_REFUSED)
  else $error("cpn_dispatch: CONFIG refused by the root without ERROR REFUSED");

endmodule
