// Repair hooks of the top testbench

  import "DPI-C" function void cpn_repair_poll(
    output int force_macro,
    output bit [REPAIR_BITS-1:0] force_word
  );
  import "DPI-C" function void cpn_repair_ecc_count(input int events);

  int               repair_force_macro = -1;
  cpn_repair_word_t repair_force_word;

  // Count ECC events at the ports and take any forced repair word
  always @(posedge clk) begin
    int ecc_events;
    bit [REPAIR_BITS-1:0] force_bits;
    ecc_events = 0;
    for (int m = 0; m < MACROS; m++) begin
      if (ecc_event[m].valid === 1'b1) ecc_events++;
    end
    cpn_repair_ecc_count(ecc_events);
    cpn_repair_poll(repair_force_macro, force_bits);
    repair_force_word = cpn_repair_word_t'(force_bits);
  end

  // Write all three copies of one repair word for a quarter cycle from the falling
  // edge. Each copy then reloads the forced majority, so the change persists. The
  // wrapper's own assertions are held off for two edges, because a word that changes
  // with no write is exactly the fault being forced.
  for (genvar m = 0; m < MACROS; m++) begin : g_repair_force
    always @(negedge clk) begin
      if (repair_force_macro == m) begin
        $assertoff(0, g_dut.dut.u_core.g_wrap[m].u_wrap);
        force g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_a = repair_force_word;
        force g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_b = repair_force_word;
        force g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_c = repair_force_word;
        #(CLK_HALF_PS / 2);
        release g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_a;
        release g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_b;
        release g_dut.dut.u_core.g_wrap[m].u_wrap.u_word_reg.copy_c;
        repeat (2) @(posedge clk);
        #1;
        $asserton(0, g_dut.dut.u_core.g_wrap[m].u_wrap);
      end
    end
  end

  // Root registers: copies reported at every edge while one is watched, and an upset of
  // one bit of one copy for a quarter cycle from the falling edge
  localparam int ROOT_BITS = 640;
  localparam int ROOT_TABLE_BITS = 9 * NODES + 1;
  localparam int ROOT_GEOMETRY_BITS = 48;

  import "DPI-C" function void cpn_repair_root_copies(
    input int target,
    input bit [ROOT_BITS-1:0] copy_a,
    input bit [ROOT_BITS-1:0] copy_b,
    input bit [ROOT_BITS-1:0] copy_c,
    input bit disagree
  );
  import "DPI-C" function void cpn_repair_root_poll(
    output int target,
    output int copy,
    output int bit_index
  );

  int                         root_target = 0;
  int                         root_copy = -1;
  int                         root_bit = 0;
  logic [ROOT_TABLE_BITS-1:0] root_table_upset;
  logic [ROOT_GEOMETRY_BITS-1:0] root_geometry_upset;

  always @(posedge clk) begin
    case (root_target)
      1:
      cpn_repair_root_copies(
          root_target, ROOT_BITS'(g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_a),
          ROOT_BITS'(g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_b),
          ROOT_BITS'(g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_c),
          g_dut.dut.u_core.u_scan_net.u_root.u_table.disagree === 1'b1);
      2:
      cpn_repair_root_copies(
          root_target, ROOT_BITS'(g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_a),
          ROOT_BITS'(g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_b),
          ROOT_BITS'(g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_c),
          g_dut.dut.u_core.u_scan_net.u_root.u_geometry.disagree === 1'b1);
      default: ;
    endcase
    cpn_repair_root_poll(root_target, root_copy, root_bit);
  end

  always @(negedge clk) begin
    if (root_target == 1 && root_copy >= 0) begin
      case (root_copy)
        0: begin
          root_table_upset = g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_a ^
              (ROOT_TABLE_BITS'(1) << (root_bit % ROOT_TABLE_BITS));
          force g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_a = root_table_upset;
        end
        1: begin
          root_table_upset = g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_b ^
              (ROOT_TABLE_BITS'(1) << (root_bit % ROOT_TABLE_BITS));
          force g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_b = root_table_upset;
        end
        default: begin
          root_table_upset = g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_c ^
              (ROOT_TABLE_BITS'(1) << (root_bit % ROOT_TABLE_BITS));
          force g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_c = root_table_upset;
        end
      endcase
      #(CLK_HALF_PS / 2);
      case (root_copy)
        0: release g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_a;
        1: release g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_b;
        default: release g_dut.dut.u_core.u_scan_net.u_root.u_table.copy_c;
      endcase
    end else if (root_target == 2 && root_copy >= 0) begin
      case (root_copy)
        0: begin
          root_geometry_upset = g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_a ^
              (ROOT_GEOMETRY_BITS'(1) << (root_bit % ROOT_GEOMETRY_BITS));
          force g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_a = root_geometry_upset;
        end
        1: begin
          root_geometry_upset = g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_b ^
              (ROOT_GEOMETRY_BITS'(1) << (root_bit % ROOT_GEOMETRY_BITS));
          force g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_b = root_geometry_upset;
        end
        default: begin
          root_geometry_upset = g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_c ^
              (ROOT_GEOMETRY_BITS'(1) << (root_bit % ROOT_GEOMETRY_BITS));
          force g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_c = root_geometry_upset;
        end
      endcase
      #(CLK_HALF_PS / 2);
      case (root_copy)
        0: release g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_a;
        1: release g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_b;
        default: release g_dut.dut.u_core.u_scan_net.u_root.u_geometry.copy_c;
      endcase
    end
  end
