  // tests of the synthesized crs_top, whose TMR copies and macros keep instances of their own

  // written by dv/gate/netlist_upsets.py from the netlist under test
  `include "tb_top_gate_flips.svh"

  // control outputs of the ports, in the order of their names below
  function automatic logic [8:0] control_outputs();
    return {u0.s_axil_awready, u0.s_axil_wready, u0.s_axil_bvalid, u0.s_axil_arready, u0.s_axil_rvalid,
            m_axi_awvalid, m_axi_wvalid, m_axi_bready, u0.irq};
  endfunction

  localparam string CONTROL_NAMES[9] = '{"s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready",
                                         "s_axil_rvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "irq"};

  function automatic void check_known(string when);
    logic [8:0] outputs = control_outputs();
    for (int i = 0; i < 9; i++)
      check(!$isunknown(outputs[8-i]), $sformatf("%s: %s is %b", when, CONTROL_NAMES[i], outputs[8-i]));
  endfunction

  // a register read after reset from X, known in every bit and equal to the model's value where the
  // model has one
  task automatic read_known(logic [17:0] address, string name);
    logic [31:0] value;
    u0.read_ok(address, value);
    check(!$isunknown(value), $sformatf("reset_x: %s reads %08h after reset from X", name, value));
    u0.read_check(address, name);
  endtask

  // Every register cell and macro word starts at X and rst_n is low from time 0. The outputs must be
  // known and low before the first clock edge and in every cycle of reset, and known in every cycle
  // after it through the init sweep and the first register accesses. The status and error counts are
  // read, and every interrupt cause is enabled, so that an unknown status also reaches irq.
  task automatic test_reset_x();
    int unknown_cycles = 0;
    check(rst_n === 1'b0, "reset_x: rst_n is not low at the start");
    #1;
    check($isunknown(gate_flip_bits(0)), $sformatf("reset_x: %s is %03b before the first clock edge",
                                                   gate_flip_name(0), gate_flip_bits(0)));
    check_known("reset_x: before the first clock edge");
    for (int i = 0; i < 8; i++) begin
      @(posedge clk);
      #1;
      check_known($sformatf("reset_x: cycle %0d of reset", i + 1));
      check(control_outputs() == 0, $sformatf("reset_x: cycle %0d of reset, control outputs %09b", i + 1,
                                              control_outputs()));
    end
    u0.reset_block(8);
    fork
      begin : watch
        forever begin
          @(posedge clk);
          #1;
          if ($isunknown(control_outputs())) unknown_cycles++;
        end
      end
      begin
        u0.start_consumer();
        u0.set_rings(DESC_RING, 4, PAY_RING, 16);
        u0.flush();
        u0.wait_init_done();
        u0.read_check(REG_ID, "ID after reset from X");
        u0.read_check(REG_CTRL, "CTRL after reset from X");
        u0.read_check(CNT_TRIGGERS, "TRIGGERS after reset from X");
        read_known(REG_IRQ_STATUS, "IRQ_STATUS");
        read_known(CNT_CE, "CE");
        read_known(CNT_UE, "UE");
        read_known(CNT_TMR_FIX, "TMR_FIX");
        read_known(REG_ERRLOG_STATUS, "ERRLOG_STATUS");
        u0.set_irq_enable(32'h3FFF);
        u0.flush();
        u0.wait_cycles(64);
      end
    join_any
    disable watch;
    check_known("reset_x: after the init sweep");
    check(unknown_cycles == 0, $sformatf("reset_x: %0d cycles after reset with an unknown control output",
                                         unknown_cycles));
    $display("reset_x: control outputs known from time 0 to cycle %0d", u0.cycle);
  endtask

  // One copy of a TMR word is flipped between clock edges by forcing its register's D to the
  // complement for one edge. A flip lands when the copy then differs from the other two, and it is
  // tried again a few cycles later where a write of the word at the same edge took it back.
  task automatic flip_copy(int index, output bit landed);
    int copy = gate_flip_copy(index);
    logic [2:0] bits;
    landed = 0;
    for (int attempt = 0; attempt < 8 && !landed; attempt++) begin
      @(negedge clk);
      gate_flip_force(index, 1);
      @(negedge clk);
      gate_flip_force(index, 0);
      bits = gate_flip_bits(index);
      landed = bits[(copy+1)%3] == bits[(copy+2)%3] && bits[copy] != bits[(copy+1)%3] && !$isunknown(bits);
      u0.wait_cycles(4);
    end
    check(landed, $sformatf("netlist_upset: %s never differed from the other copies", gate_flip_name(index)));
    bits = gate_flip_bits(index);
    check(bits == 3'b000 || bits == 3'b111,
          $sformatf("netlist_upset: %s copies %03b four cycles after the flip", gate_flip_name(index), bits));
    $display("netlist_upset: flipped %s at cycle %0d", gate_flip_name(index), u0.cycle);
  endtask

  // the ring macro of channels 2 and 3, at the word of channel 3 holding frame seq
  localparam int GATE_RING_MACRO = 1;
  localparam int GATE_RING_CHANNEL = 3;

  task automatic flip_ring_word(longint unsigned seq, int bit_index, output int address);
    address = (GATE_RING_CHANNEL % 2) * 1024 + int'((seq / 4) % 1024);
    @(negedge clk);
    u0.u_dut.\u_capture.g_ring[1].u_ring.g_macro.u_ram.u_macro .flip_bit(address, bit_index);
    $display("netlist_upset: flipped ring macro %0d word %0d bit %0d at cycle %0d", GATE_RING_MACRO, address,
             bit_index, u0.cycle);
  endtask

  // every error log entry names the flipped ring word as corrected, and the log empties
  task automatic check_ring_log(int address, int corrected);
    logic [31:0] status;
    logic [31:0] entry;
    u0.read_ok(REG_ERRLOG_STATUS, status);
    check(status[8] == 0 && int'(status[4:0]) == corrected,
          $sformatf("netlist_upset: ERRLOG_STATUS %08h, expected %0d entries and no overflow", status, corrected));
    repeat (int'(status[4:0])) begin
      u0.read_ok(REG_ERRLOG_ENTRY, entry);
      check(entry[31] && !entry[30] && int'(entry[21:16]) == GATE_RING_MACRO && int'(entry[15:0]) == address,
            $sformatf("netlist_upset: ERRLOG_ENTRY %08h, expected a corrected entry of memory %0d word %0d", entry,
                      GATE_RING_MACRO, address));
      u0.queue_write(REG_CMD, 32'h8);
      u0.flush();
    end
    u0.read_ok(REG_ERRLOG_STATUS, status);
    check(status[4:0] == 0, $sformatf("netlist_upset: ERRLOG_STATUS %08h after popping every entry", status));
  endtask

  // The smoke test's traffic with one flipped bit in a ring word of the event's pretrigger and one
  // flipped copy in each of several TMR words, the first GATE_CAPTURE_FLIPS while the window is
  // captured and the rest from the window's close on, while the event is processed. A second impact
  // follows the first record, so that the words flipped ahead of their next use are used again. Every
  // record must match the model, CE must count the ring word and TMR_FIX every flipped copy.
  localparam int GATE_CAPTURE_FLIPS = 3;

  task automatic test_netlist_upset();
    localparam int W = 512;
    localparam int P = 128;
    longint unsigned onset;
    logic [31:0] corrected;
    int address;
    int landed = 0;
    bring_up(W, P);
    onset = u0.u_adc.frame + 400;
    impact_in(400, 3000.0, GATE_RING_CHANNEL, 2);
    u0.wait_frames(420);
    flip_ring_word(onset - 40, $urandom_range(63), address);
    for (int i = 0; i < GATE_FLIPS; i++) begin
      bit flipped;
      if (i == GATE_CAPTURE_FLIPS) u0.wait_frames(int'(onset + W - P + 2 - u0.u_adc.frame));
      flip_copy(i, flipped);
      if (flipped) landed++;
      u0.wait_cycles(100);
    end
    wait_records(1, 300000);
    impact_in(300, 2500.0, 12, 1);
    wait_records(2, 300000);
    finish();
    u0.read_ok(CNT_CE, corrected);
    check(corrected >= 1 && corrected <= 2, $sformatf("netlist_upset: CE %0d after one flipped ring bit", corrected));
    check_ring_log(address, int'(corrected));
    expect_counter(CNT_UE, "UE after single flips", 0);
    expect_counter(CNT_TMR_FIX, "TMR_FIX after one flip in each TMR word", landed);
    expect_counter(CNT_RECORDS, "RECORDS after two impacts", 2);
    $display("netlist_upset: %0d of %0d TMR flips landed, CE %0d", landed, GATE_FLIPS, corrected);
  endtask

  // cycles simulated, and the bursts that the port checker bound to the netlist counted (modulo 256)
  final
    $display("netlist run: %0d cycles, %0d bursts at the port checker", u0.cycle, u0.u_dut.u_checker.aw_count_reg);

  `define CRS_GATE_TESTS \
    `CRS_TEST(reset_x) \
    `CRS_TEST(netlist_upset)

  `define CRS_GATE_NAMES "reset_x netlist_upset"
