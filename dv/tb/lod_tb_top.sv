// Top-level testbench: the core, the AXI memory model and the device
/* verilator lint_off BLKSEQ */ // testbench processes update their own bookkeeping at once
/* verilator lint_off PROCASSINIT */ // testbench variables start from their declared values
/* verilator lint_off UNUSEDSIGNAL */ // models read only the fields they check
/* verilator lint_off SYNCASYNCNET */ // the bench samples its own reset in clocked checks
module lod_tb_top;
  import lod_pkg::*;
  import lod_tb_pkg::*;

  logic         clk = 1'b0;
  logic         rst_n;
  logic [63:0]  time_value;
  logic [63:0]  hart_id;
  logic [39:0]  boot_address;
  logic         m_external_irq;
  logic         s_external_irq;
  logic         m_software_irq;
  logic         device_m_external_irq;
  logic         device_s_external_irq;
  logic         device_m_software_irq;
  logic         exit_valid;
  logic [63:0]  exit_code;

  logic         axi_awvalid;
  logic         axi_awready;
  logic [3:0]   axi_awid;
  logic [39:0]  axi_awaddr;
  logic [7:0]   axi_awlen;
  logic [2:0]   axi_awsize;
  logic [1:0]   axi_awburst;
  logic         axi_awlock;
  logic [3:0]   axi_awcache;
  logic [2:0]   axi_awprot;
  logic         axi_wvalid;
  logic         axi_wready;
  logic [127:0] axi_wdata;
  logic [15:0]  axi_wstrb;
  logic         axi_wlast;
  logic         axi_bvalid;
  logic         axi_bready;
  logic [3:0]   axi_bid;
  logic [1:0]   axi_bresp;
  logic         axi_arvalid;
  logic         axi_arready;
  logic [3:0]   axi_arid;
  logic [39:0]  axi_araddr;
  logic [7:0]   axi_arlen;
  logic [2:0]   axi_arsize;
  logic [1:0]   axi_arburst;
  logic         axi_arlock;
  logic [3:0]   axi_arcache;
  logic [2:0]   axi_arprot;
  logic         axi_rvalid;
  logic         axi_rready;
  logic [3:0]   axi_rid;
  logic [127:0] axi_rdata;
  logic [1:0]   axi_rresp;
  logic         axi_rlast;

  logic         dev_read_valid;
  logic [11:0]  dev_read_offset;
  logic [63:0]  dev_read_data;
  logic         dev_write_valid;
  logic [11:0]  dev_write_offset;
  logic [63:0]  dev_write_data;
  logic [7:0]   dev_write_strb;
  int unsigned  data_reads_outstanding;

  // Settings
  longint       timeout_cycles = 2000000;
  longint       hang_cycles = 20000;
  int unsigned  time_divider = 10;
  longint       reset_pulse_at = 0;
  int unsigned  reset_pulse_cycles = 8;
  bit           irq_after_reset = 0;
  longint       cycle = 0;
  longint       last_retire_cycle = 0;
  int unsigned  time_prescale = 0;
  int unsigned  post_reset_cycles = 0;
  int unsigned  runahead_max = 0;
  int unsigned  runahead_episode_max = 0;
  int unsigned  runahead_episode_new = 0;
  int unsigned  runahead_episode_new_max = 0;
  int unsigned  overall_max = 0;
  int unsigned  episodes = 0;
  bit           runahead_was_active = 0;
  logic [33:0]  prefetch_line [$];
  int unsigned  prefetch_episode [$];
  bit           runahead_native = 0;
  int unsigned  native_episodes = 0;
  int unsigned  short_episodes = 0;
  int unsigned  cycles_since_entry = 0;
  int unsigned  runahead_native_max = 0;
  bit           finished = 0;
  logic         rst_n_previous = 1'b0;
  int unsigned  reset_pulse_refills = 0;
  int unsigned  reset_pulse_lookups = 0;
  logic [39:0]  refill_address [16][$];
  logic [39:0]  write_address [16][$];
  logic [39:0]  boot_reset_value = TB_MEMORY_BASE;
  logic [39:0]  boot_pulse_value;
  bit           boot_pulse_jump = 0;
  logic [39:0]  boot_later_value;
  int unsigned  boot_change_after = 0;
  int unsigned  boot_cycles = 0;
  logic [39:0]  boot_sampled;
  bit           boot_fetch_seen = 0;
  int unsigned  boot_fetches = 0;
  int unsigned  boot_errors = 0;

  // Core state that the bench follows, read at the commit unit's ports through
  // its bound monitor. A netlist keeps the unit with its port names, so the
  // same references hold there.
  runahead_ctrl_t core_runahead_ctrl;
  retire_t        core_retire;
  csr_cfg_t       core_csr_cfg;

  assign core_runahead_ctrl = u_core.u_commit.u_commit_monitor.runahead_ctrl;
  assign core_retire = u_core.u_commit.u_commit_monitor.commit_retire;
  assign core_csr_cfg = u_core.u_commit.u_commit_monitor.csr_cfg;

  // Clock and reset
  always #5 clk = ~clk;

  initial begin
    hart_id = 64'd0;
    void'($value$plusargs("timeout=%d", timeout_cycles));
    void'($value$plusargs("hang_cycles=%d", hang_cycles));
    void'($value$plusargs("time_divider=%d", time_divider));
    void'($value$plusargs("reset_pulse_at=%d", reset_pulse_at));
    void'($value$plusargs("reset_pulse_cycles=%d", reset_pulse_cycles));
    void'($value$plusargs("irq_after_reset=%d", irq_after_reset));
    void'($value$plusargs("reset_pulse_refills=%d", reset_pulse_refills));
    void'($value$plusargs("reset_pulse_lookups=%d", reset_pulse_lookups));
    lod_tb_line_pkg::configure();
    void'($value$plusargs("hart_id=%h", hart_id));
    void'($value$plusargs("boot_address=%h", boot_reset_value));
    boot_pulse_value = boot_reset_value;
    boot_pulse_jump = $value$plusargs("boot_address_pulse=%h", boot_pulse_value);
    void'($value$plusargs("boot_address_later=%h", boot_later_value));
    void'($value$plusargs("boot_change_after=%d", boot_change_after));
    boot_address = boot_reset_value;
    if (time_divider == 0) begin
      time_divider = 1;
    end
    // Start high so that the assertion at time 1 is an edge the flops see
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Mid-traffic reset of the core and the memory model together. The reset is
  // asserted between clock edges, as an asynchronous reset may be. With
  // +reset_pulse_refills it waits from that cycle on until so many data
  // refills are outstanding, and with +reset_pulse_lookups until so many
  // lookup refill reads (ID 12) are.
  bit reset_pulse_done = 0;
  always @(posedge clk) begin
    if (reset_pulse_at != 0 && cycle >= reset_pulse_at && !reset_pulse_done
        && data_reads_outstanding >= reset_pulse_refills
        && u_memory.read_queue[12].size() >= reset_pulse_lookups) begin
      reset_pulse_done = 1;
      #2 rst_n = 1'b0;
      $display("tb: reset pulse at cycle %0d with %0d data refills and %0d lookup reads outstanding",
               cycle, data_reads_outstanding, u_memory.read_queue[12].size());
      repeat (reset_pulse_cycles) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // Boot address: the reset value through the first reset, the pulse value
  // through a mid-traffic reset, and the later value from +boot_change_after
  // cycles after each reset on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_address <= reset_pulse_done ? boot_pulse_value : boot_reset_value;
      boot_cycles <= 0;
    end else begin
      if (boot_cycles == 0) begin
        boot_sampled = boot_address;
      end
      if (boot_cycles != '1) begin
        boot_cycles <= boot_cycles + 1;
      end
      if (boot_change_after != 0 && boot_cycles + 1 == boot_change_after) begin
        boot_address <= boot_later_value;
      end
    end
  end

  // Code at the other boot addresses. The later address holds a program that
  // ends the test with exit code 0xb0, so running it fails. A pulse address
  // given as a plusarg holds a jump to the program at the memory base.
  task automatic write_code(logic [39:0] address, logic [31:0] code [$]);
    foreach (code[i]) begin
      for (int half = 0; half < 2; half++) begin
        logic [39:0] location = address + 40'(4 * i + 2 * half);
        u_memory.write_word(location, 128'(code[i][16*half +: 16]) << (8 * location[3:0]),
                            16'b11 << location[3:0]);
      end
    end
  endtask

  initial begin
    #1;
    if (boot_change_after != 0) begin
      // lui t0, 0x40000; li t1, 0xb0; sd t1, 0(t0); j .
      write_code(boot_later_value, {32'h4000_02b7, 32'h0b00_0313, 32'h0062_b023, 32'h0000_006f});
    end
    if (boot_pulse_jump) begin
      // li t0, 1; slli t0, t0, 31; jr t0
      write_code(boot_pulse_value, {32'h0010_0293, 32'h01f2_9293, 32'h0002_8067});
    end
  end

  // The first instruction read after each reset must be the line of the boot
  // address sampled as that reset ended
  always @(posedge clk) begin
    if (!rst_n) begin
      boot_fetch_seen = 0;
    end else if (!boot_fetch_seen && axi_arvalid && axi_arready && axi_arid <= 4'd1) begin
      boot_fetch_seen = 1;
      boot_fetches++;
      if (axi_araddr != {boot_sampled[39:6], 6'd0}) begin
        boot_errors++;
        $error("tb: first instruction read after reset at 0x%h, boot address 0x%h", axi_araddr, boot_sampled);
      end
    end
  end

  // Time base
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_value <= '0;
      time_prescale <= 0;
    end else if (time_prescale + 1 >= time_divider) begin
      time_value <= time_value + 1;
      time_prescale <= 0;
    end else begin
      time_prescale <= time_prescale + 1;
    end
  end

  // An interrupt line raised in the first cycles after reset must be harmless,
  // because every interrupt is disabled until software enables it.
  assign m_external_irq = device_m_external_irq || (irq_after_reset && post_reset_cycles != 0);
  assign s_external_irq = device_s_external_irq || (irq_after_reset && post_reset_cycles != 0);
  assign m_software_irq = device_m_software_irq || (irq_after_reset && post_reset_cycles != 0);

  lod_core u_core (
    .clk            (clk),
    .rst_n          (rst_n),
    .boot_address   (boot_address),
    .hart_id        (hart_id),
    .time_value     (time_value),
    .m_external_irq (m_external_irq),
    .s_external_irq (s_external_irq),
    .m_software_irq (m_software_irq),
    .axi_awvalid    (axi_awvalid),
    .axi_awready    (axi_awready),
    .axi_awid       (axi_awid),
    .axi_awaddr     (axi_awaddr),
    .axi_awlen      (axi_awlen),
    .axi_awsize     (axi_awsize),
    .axi_awburst    (axi_awburst),
    .axi_awlock     (axi_awlock),
    .axi_awcache    (axi_awcache),
    .axi_awprot     (axi_awprot),
    .axi_wvalid     (axi_wvalid),
    .axi_wready     (axi_wready),
    .axi_wdata      (axi_wdata),
    .axi_wstrb      (axi_wstrb),
    .axi_wlast      (axi_wlast),
    .axi_bvalid     (axi_bvalid),
    .axi_bready     (axi_bready),
    .axi_bid        (axi_bid),
    .axi_bresp      (axi_bresp),
    .axi_arvalid    (axi_arvalid),
    .axi_arready    (axi_arready),
    .axi_arid       (axi_arid),
    .axi_araddr     (axi_araddr),
    .axi_arlen      (axi_arlen),
    .axi_arsize     (axi_arsize),
    .axi_arburst    (axi_arburst),
    .axi_arlock     (axi_arlock),
    .axi_arcache    (axi_arcache),
    .axi_arprot     (axi_arprot),
    .axi_rvalid     (axi_rvalid),
    .axi_rready     (axi_rready),
    .axi_rid        (axi_rid),
    .axi_rdata      (axi_rdata),
    .axi_rresp      (axi_rresp),
    .axi_rlast      (axi_rlast)
  );

  lod_tb_axi_mem u_memory (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .axi_awvalid            (axi_awvalid),
    .axi_awready            (axi_awready),
    .axi_awid               (axi_awid),
    .axi_awaddr             (axi_awaddr),
    .axi_awlen              (axi_awlen),
    .axi_awsize             (axi_awsize),
    .axi_awburst            (axi_awburst),
    .axi_wvalid             (axi_wvalid),
    .axi_wready             (axi_wready),
    .axi_wdata              (axi_wdata),
    .axi_wstrb              (axi_wstrb),
    .axi_wlast              (axi_wlast),
    .axi_bvalid             (axi_bvalid),
    .axi_bready             (axi_bready),
    .axi_bid                (axi_bid),
    .axi_bresp              (axi_bresp),
    .axi_arvalid            (axi_arvalid),
    .axi_arready            (axi_arready),
    .axi_arid               (axi_arid),
    .axi_araddr             (axi_araddr),
    .axi_arlen              (axi_arlen),
    .axi_arsize             (axi_arsize),
    .axi_arburst            (axi_arburst),
    .axi_rvalid             (axi_rvalid),
    .axi_rready             (axi_rready),
    .axi_rid                (axi_rid),
    .axi_rdata              (axi_rdata),
    .axi_rresp              (axi_rresp),
    .axi_rlast              (axi_rlast),
    .dev_read_valid         (dev_read_valid),
    .dev_read_offset        (dev_read_offset),
    .dev_read_data          (dev_read_data),
    .dev_write_valid        (dev_write_valid),
    .dev_write_offset       (dev_write_offset),
    .dev_write_data         (dev_write_data),
    .dev_write_strb         (dev_write_strb),
    .data_reads_outstanding (data_reads_outstanding)
  );

  lod_tb_device u_device (
    .clk              (clk),
    .rst_n            (rst_n),
    .time_value       (time_value),
    .runahead_enter   (rst_n && core_runahead_ctrl.enter),
    .runahead_active  (rst_n && core_runahead_ctrl.active),
    .data_refills_open (data_reads_outstanding),
    .dev_read_valid   (dev_read_valid),
    .dev_read_offset  (dev_read_offset),
    .dev_read_data    (dev_read_data),
    .dev_write_valid  (dev_write_valid),
    .dev_write_offset (dev_write_offset),
    .dev_write_data   (dev_write_data),
    .dev_write_strb   (dev_write_strb),
    .m_software_irq   (device_m_software_irq),
    .m_external_irq   (device_m_external_irq),
    .s_external_irq   (device_s_external_irq),
    .exit_valid       (exit_valid),
    .exit_code        (exit_code)
  );

  always @(negedge clk) begin
    lod_tb_line_pkg::now++;
  end

  // Data refills and device reads at the bus, line by line
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (refill_address[i]) begin
        refill_address[i].delete();
        write_address[i].delete();
      end
      lod_tb_line_pkg::reset();
    end else begin
      if (axi_arvalid && axi_arready && axi_arid >= 4'd2 && axi_arid <= 4'd9) begin
        refill_address[axi_arid].push_back(axi_araddr);
        lod_tb_line_pkg::refill_read(axi_araddr, core_runahead_ctrl.active, data_reads_outstanding,
                                     tc_overlaps({axi_araddr[39:6], 6'd0}, {axi_araddr[39:6], 6'h3f},
                                                 core_csr_cfg.tc_base, core_csr_cfg.tc_mask));
      end
      if (axi_awvalid && axi_awready) begin
        write_address[axi_awid].push_back(axi_awaddr);
        lod_tb_line_pkg::write_request(axi_awaddr);
      end
      if (axi_bvalid && axi_bready && write_address[axi_bid].size() != 0) begin
        lod_tb_line_pkg::write_response(write_address[axi_bid].pop_front());
      end
      if (axi_arvalid && axi_arready && is_device(axi_araddr)) begin
        lod_tb_line_pkg::device_read();
      end
      if (axi_rvalid && axi_rready && axi_rlast && axi_rid >= 4'd2 && axi_rid <= 4'd9
          && refill_address[axi_rid].size() != 0) begin
        lod_tb_line_pkg::refill_response(refill_address[axi_rid].pop_front(), axi_rresp != 2'b00);
      end
    end
  end

  // Locked and exclusive accesses are never used
  a_no_lock: assert property (@(posedge clk) disable iff (!rst_n)
    (axi_arvalid |-> !axi_arlock) and (axi_awvalid |-> !axi_awlock))
    else $error("tb: AXI lock asserted");

  // Progress, end of test and figures
  always @(posedge clk) begin
    cycle++;
    if (rst_n && !rst_n_previous) begin
      post_reset_cycles = 4;
    end else if (post_reset_cycles != 0) begin
      post_reset_cycles--;
    end
    rst_n_previous = rst_n;
    if (!rst_n || core_retire.valid) begin
      last_retire_cycle = cycle;
    end

    if (rst_n && data_reads_outstanding > overall_max) begin
      overall_max = data_reads_outstanding;
    end
    if (rst_n && core_runahead_ctrl.enter) begin
      lod_tb_line_pkg::runahead_entry();
    end
    if (rst_n && core_runahead_ctrl.active) begin
      if (!runahead_was_active) begin
        episodes++;
        runahead_episode_max = data_reads_outstanding;
        runahead_episode_new = 0;
        runahead_native = core_csr_cfg.native_mode;
        if (runahead_native) begin
          native_episodes++;
        end
      end
      if (data_reads_outstanding > runahead_episode_max) begin
        runahead_episode_max = data_reads_outstanding;
      end
      if (axi_arvalid && axi_arready && axi_arid >= 4'd2 && axi_arid <= 4'd9) begin
        runahead_episode_new++;
        prefetch_line.push_back(axi_araddr[39:6]);
        prefetch_episode.push_back(episodes);
      end
      if (runahead_episode_max > runahead_max) begin
        runahead_max = runahead_episode_max;
      end
      if (runahead_native && runahead_episode_max > runahead_native_max) begin
        runahead_native_max = runahead_episode_max;
      end
      if (runahead_episode_new > runahead_episode_new_max) begin
        runahead_episode_new_max = runahead_episode_new;
      end
    end
    runahead_was_active = rst_n && core_runahead_ctrl.active;

    // Shortest episodes: the trigger returned in the entry cycle or the next,
    // and the registered exit follows two cycles after entry
    if (rst_n && core_runahead_ctrl.exit && cycles_since_entry == 1) begin
      short_episodes++;
    end
    if (rst_n && core_runahead_ctrl.enter) begin
      cycles_since_entry = 0;
    end else if (cycles_since_entry != '1) begin
      cycles_since_entry++;
    end

    if (!finished) begin
      if (exit_valid) begin
        finished = 1;
        finish_test(exit_code == 0, $sformatf("exit code %0d", exit_code));
      end else if (cycle >= timeout_cycles) begin
        finished = 1;
        finish_test(0, $sformatf("timeout after %0d cycles", cycle));
      end else if (cycle - last_retire_cycle >= hang_cycles) begin
        finished = 1;
        finish_test(0, $sformatf("no instruction retired for %0d cycles (last pc 0x%h)",
                                 hang_cycles, core_retire.pc));
      end else if (cycle % 1024 == 0) begin
        lod_tb_store_pkg::check_pending(0);
      end
    end
  end

  // Data refills sent in runahead against the lines that loads and stores
  // later used outside runahead
  function automatic void report_prefetch();
    int unsigned needed = 0;
    int unsigned most = 0;
    int unsigned in_episode = 0;
    for (int i = 0; i < prefetch_line.size(); i++) begin
      if (i == 0 || prefetch_episode[i] != prefetch_episode[i-1]) begin
        in_episode = 0;
      end
      if (lod_tb_store_pkg::needed_line.exists(prefetch_line[i])) begin
        needed++;
        in_episode++;
        if (in_episode > most) begin
          most = in_episode;
        end
      end
    end
    $display("prefetch: %0d lines sent in runahead, %0d of them used by the program, most used in one episode %0d",
             prefetch_line.size(), needed, most);
  endfunction

  task automatic finish_test(bit passed, string reason);
    $display("tb: %s at cycle %0d", reason, cycle);
    $display("runahead: episodes %0d, most refills outstanding in one episode %0d, most sent in one episode %0d, most outstanding overall %0d",
             episodes, runahead_max, runahead_episode_new_max, overall_max);
    report_prefetch();
    lod_tb_line_pkg::report();
    lod_tb_line_pkg::report_entries();
    $display("runahead: native episodes %0d, most refills outstanding in one native episode %0d",
             native_episodes, runahead_native_max);
    $display("runahead: %0d episodes ended two cycles after entry", short_episodes);
    $display("runahead: %0d invalid store data in the store buffer, %0d from younger bundles, %0d loads waited for it",
             lod_tb_store_pkg::invalid_data, lod_tb_store_pkg::invalid_data_younger,
             lod_tb_store_pkg::invalid_data_loads);
    $display("tb: %0d reads and %0d writes accepted", u_memory.reads_accepted,
             u_memory.writes_accepted);
    u_core.u_commit.u_commit_monitor.report();
    $display("tb: %0d first instruction reads after reset checked against the boot address, %0d wrong",
             boot_fetches, boot_errors);
    lod_tb_store_pkg::check_pending(1);
    if (lod_tb_store_pkg::errors != 0) begin
      passed = 0;
      reason = $sformatf("%s; %0d store scoreboard errors", reason, lod_tb_store_pkg::errors);
    end
    if (lod_tb_line_pkg::errors != 0) begin
      passed = 0;
      reason = $sformatf("%s; %0d refill check errors", reason, lod_tb_line_pkg::errors);
    end
    if (boot_errors != 0) begin
      passed = 0;
      reason = $sformatf("%s; %0d first instruction reads away from the boot address", reason, boot_errors);
    end
    if (passed) begin
      $display("TEST PASSED");
    end else begin
      $error("tb: %s", reason);
      $display("TEST FAILED");
    end
    $finish;
  endtask

endmodule
