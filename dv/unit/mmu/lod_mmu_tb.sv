// Directed unit testbench of lod_mmu: walks, bitmap reads, protection and restarts
module lod_mmu_tb;
  import lod_pkg::*;

  localparam int unsigned LATENCY = 3;
  localparam int unsigned TIMEOUT = 5000;
  localparam logic [PADDR_W-1:0] TABLE_POOL = 40'h00_8100_0000;
  localparam logic [PADDR_W-1:0] ERROR_WORD = 40'h00_8F00_0000;

  logic clk;
  logic rst_n;

  csr_cfg_t         csr_cfg;
  tlb_req_t         itlb_req;
  logic             itlb_ready;
  tlb_fill_t        itlb_fill;
  tlb_req_t [1:0]   dtlb_req;
  logic [1:0]       dtlb_bare;
  logic [1:0]       dtlb_ready;
  tlb_fill_t        dtlb_fill;
  tlb_flush_t       tlb_flush;
  ptw_req_t         ptw_req;
  logic             ptw_ready;
  ptw_resp_t        ptw_resp;
  commit_mmu_t      commit_ctrl;
  logic             commit_done;

  lod_mmu u_mmu (
    .clk                  (clk),
    .rst_n                (rst_n),
    .csr_cfg              (csr_cfg),
    .fetch_mmu_itlb_req   (itlb_req),
    .mmu_fetch_itlb_ready (itlb_ready),
    .mmu_fetch_itlb_fill  (itlb_fill),
    .lsu_mmu_dtlb_req     (dtlb_req),
    .lsu_mmu_dtlb_bare    (dtlb_bare),
    .mmu_lsu_dtlb_ready   (dtlb_ready),
    .mmu_lsu_dtlb_fill    (dtlb_fill),
    .mmu_tlb_flush        (tlb_flush),
    .mmu_lsu_ptw_req      (ptw_req),
    .lsu_mmu_ptw_ready    (ptw_ready),
    .lsu_mmu_ptw_resp     (ptw_resp),
    .commit_mmu_ctrl      (commit_ctrl),
    .mmu_commit_done      (commit_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned error_count;

  task automatic fail(input string message);
    $error("mmu_tb: %s", message);
    error_count++;
  endtask

  // Memory of doublewords; page tables come from a pool
  logic [XLEN-1:0]    memory[logic [PADDR_W-1:0]];
  logic [PADDR_W-1:0] pool_next;

  function automatic logic [XLEN-1:0] read_word(input logic [PADDR_W-1:0] address);
    return memory.exists(address) ? memory[address] : '0;
  endfunction

  function automatic logic [PADDR_W-1:0] new_table();
    logic [PADDR_W-1:0] address;
    address = pool_next;
    pool_next = pool_next + 40'h1000;
    return address;
  endfunction

  // Maps one 4 KB page; a missing table below the root is allocated, or taken
  // from level1_at when that is given
  function automatic void map_page(input logic [PADDR_W-1:0] root, input logic [VPN_W-1:0] vpn,
                                   input logic [PADDR_W-1:0] physical,
                                   input logic [PADDR_W-1:0] level1_at = '0);
    logic [PADDR_W-1:0] table_address;
    logic [PADDR_W-1:0] entry_address;
    logic [XLEN-1:0]    entry;
    table_address = root;
    for (int level = 2; level > 0; level--) begin
      entry_address = table_address + PADDR_W'({vpn[level*9+:9], 3'b000});
      entry = read_word(entry_address);
      if (!entry[0]) begin
        logic [PADDR_W-1:0] below;
        below = (level == 2 && level1_at != '0) ? level1_at : new_table();
        entry = XLEN'({below[PADDR_W-1:12], 10'h001});
        memory[entry_address] = entry;
      end
      table_address = {entry[10+:PPN_W], 12'h000};
    end
    entry_address = table_address + PADDR_W'({vpn[8:0], 3'b000});
    // V, R, W, A, D
    memory[entry_address] = XLEN'({physical[PADDR_W-1:12], 10'h0c7});
  endfunction

  function automatic void set_translated(input logic [PADDR_W-1:0] bitmap_base,
                                         input logic [PPN_W-1:0] ppn, input bit value);
    logic [PADDR_W-1:0] byte_address;
    logic [PADDR_W-1:0] word_address;
    logic [XLEN-1:0]    word;
    int unsigned        bit_index;
    byte_address = bitmap_base + PADDR_W'(ppn >> 3);
    word_address = {byte_address[PADDR_W-1:3], 3'b000};
    bit_index = 8 * int'(byte_address[2:0]) + int'(ppn[2:0]);
    word = read_word(word_address);
    word[bit_index] = value;
    memory[word_address] = word;
  endfunction

  // D-cache side: one read per walk, answered after LATENCY cycles unless held
  logic [1:0]               hold;
  logic                     hold_bitmap;
  logic [1:0]               pending;
  logic [1:0][PADDR_W-1:0]  pending_address;
  logic [1:0]               pending_bitmap;
  int unsigned              pending_age[2];
  int unsigned              pte_reads;
  int unsigned              bitmap_reads;
  int unsigned              most_pending;
  logic [PADDR_W-1:0]       range_base;
  logic [PADDR_W-1:0]       range_limit;
  bit                       range_on;

  // The D-cache port can refuse two cycles of every three
  logic       port_stall;
  logic [1:0] port_phase;

  always @(posedge clk) begin
    port_phase <= (!rst_n || port_phase == 2'd2) ? 2'd0 : port_phase + 2'd1;
  end

  assign ptw_ready = !(port_stall && port_phase != 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      ptw_resp <= '0;
    end else begin
      logic [1:0] next_pending;
      bit         answered;
      next_pending = pending;
      answered = 0;
      ptw_resp <= '0;
      for (int walk = 0; walk < 2; walk++) begin
        if (pending[walk]) begin
          pending_age[walk] <= pending_age[walk] + 1;
        end
      end
      for (int walk = 0; walk < 2; walk++) begin
        if (!answered && pending[walk] && !hold[walk] && !(pending_bitmap[walk] && hold_bitmap)
            && pending_age[walk] >= LATENCY) begin
          ptw_resp.valid <= 1'b1;
          ptw_resp.walk_id <= 1'(walk);
          ptw_resp.data <= read_word(pending_address[walk]);
          ptw_resp.access_fault <= pending_address[walk] == ERROR_WORD;
          next_pending[walk] = 1'b0;
          answered = 1;
        end
      end
      if (ptw_req.valid && ptw_ready) begin
        if (next_pending[ptw_req.walk_id]) begin
          fail("second read of one walk");
        end
        next_pending[ptw_req.walk_id] = 1'b1;
        pending_address[ptw_req.walk_id] <= ptw_req.paddr;
        pending_bitmap[ptw_req.walk_id] <= ptw_req.bitmap;
        pending_age[ptw_req.walk_id] <= 0;
        if (ptw_req.bitmap) begin
          bitmap_reads++;
        end else begin
          pte_reads++;
          if (range_on && ptw_req.paddr >= range_base && ptw_req.paddr <= range_limit) begin
            fail($sformatf("PTE read at %h inside the translation cache range", ptw_req.paddr));
          end
        end
      end
      pending <= next_pending;
      if ($countones(next_pending) > most_pending) begin
        most_pending = $countones(next_pending);
      end
    end
  end

  // Fills seen, by VPN
  tlb_fill_t dtlb_fills[$];
  tlb_fill_t itlb_fills[$];

  always @(posedge clk) begin
    if (rst_n && dtlb_fill.valid) begin
      dtlb_fills.push_back(dtlb_fill);
    end
    if (rst_n && itlb_fill.valid) begin
      itlb_fills.push_back(itlb_fill);
    end
  end

  // Requests, held until taken
  task automatic request(input int requester, input logic [VPN_W-1:0] vpn, input bit bare = 0);
    tlb_req_t word;
    word = '0;
    word.valid = 1'b1;
    word.vpn = vpn;
    word.asid = csr_cfg.asid;
    word.generation = csr_cfg.generation;
    if (requester == 0) begin
      itlb_req <= word;
    end else begin
      dtlb_req[requester-1] <= word;
      dtlb_bare[requester-1] <= bare;
    end
    for (int cycle = 0; cycle < TIMEOUT; cycle++) begin
      @(posedge clk);
      if (requester == 0 ? itlb_ready : dtlb_ready[requester-1]) begin
        break;
      end
    end
    if (requester == 0) begin
      itlb_req.valid <= 1'b0;
    end else begin
      dtlb_req[requester-1].valid <= 1'b0;
      dtlb_bare[requester-1] <= 1'b0;
    end
  endtask

  function automatic int count_fills(input bit dtlb, input logic [VPN_W-1:0] vpn);
    int count;
    count = 0;
    if (dtlb) begin
      foreach (dtlb_fills[i]) count += int'(dtlb_fills[i].vpn == vpn);
    end else begin
      foreach (itlb_fills[i]) count += int'(itlb_fills[i].vpn == vpn);
    end
    return count;
  endfunction

  function automatic tlb_fill_t last_fill(input bit dtlb, input logic [VPN_W-1:0] vpn);
    tlb_fill_t found;
    found = '0;
    if (dtlb) begin
      foreach (dtlb_fills[i]) if (dtlb_fills[i].vpn == vpn) found = dtlb_fills[i];
    end else begin
      foreach (itlb_fills[i]) if (itlb_fills[i].vpn == vpn) found = itlb_fills[i];
    end
    return found;
  endfunction

  task automatic wait_fills(input bit dtlb, input logic [VPN_W-1:0] vpn, input int count);
    for (int cycle = 0; cycle < TIMEOUT; cycle++) begin
      if (count_fills(dtlb, vpn) >= count) begin
        return;
      end
      @(posedge clk);
    end
    fail($sformatf("no %s fill for VPN %h", dtlb ? "DTLB" : "ITLB", vpn));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic flush_all();
    commit_ctrl.sfence <= 1'b1;
    commit_ctrl.flush.valid <= 1'b1;
    commit_ctrl.flush.all_addresses <= 1'b1;
    commit_ctrl.flush.all_asids <= 1'b1;
    @(posedge clk);
    commit_ctrl <= '0;
    for (int cycle = 0; cycle < TIMEOUT && !commit_done; cycle++) begin
      @(posedge clk);
    end
    csr_cfg.generation <= csr_cfg.generation + 1'b1;
    idle(2);
  endtask

  // SFENCE.VMA of one page, or of every address of one ASID, answered by done
  task automatic flush_asid(input logic [VPN_W-1:0] vpn, input logic [ASID_W-1:0] asid,
                            input bit all_addresses);
    commit_ctrl.sfence <= 1'b1;
    commit_ctrl.flush.valid <= 1'b1;
    commit_ctrl.flush.all_addresses <= all_addresses;
    commit_ctrl.flush.vpn <= vpn;
    commit_ctrl.flush.asid <= asid;
    @(posedge clk);
    commit_ctrl <= '0;
    for (int cycle = 0; cycle < TIMEOUT && !commit_done; cycle++) begin
      @(posedge clk);
    end
  endtask

  task automatic set_satp(input logic [ASID_W-1:0] asid, input logic [PADDR_W-1:0] root);
    csr_cfg.asid <= asid;
    csr_cfg.root_ppn <= (PPN_W+16)'(root[PADDR_W-1:12]);
    @(posedge clk);
  endtask

  task automatic check_fill(input bit dtlb, input logic [VPN_W-1:0] vpn, input logic [PADDR_W-1:0] physical,
                            input bit translated, input bit access_fault, input string name);
    tlb_fill_t fill;
    fill = last_fill(dtlb, vpn);
    if (access_fault) begin
      if (!fill.access_fault || fill.page_fault) begin
        fail($sformatf("%s: expected an access fault, fill %p", name, fill));
      end
    end else if (fill.access_fault || fill.page_fault || fill.entry.ppn != physical[PADDR_W-1:12]
                 || (dtlb && fill.entry.translated != translated)) begin
      fail($sformatf("%s: fill ppn %h translated %0d faults %0d%0d, expected ppn %h translated %0d",
                     name, fill.entry.ppn, fill.entry.translated, fill.page_fault, fill.access_fault,
                     physical[PADDR_W-1:12], translated));
    end
  endtask

  // Pages of the tests
  localparam logic [PADDR_W-1:0] ROOT_A = 40'h00_8000_0000 + 40'h0100_0000 - 40'h2000;
  localparam logic [PADDR_W-1:0] ROOT_B = 40'h00_8000_0000 + 40'h0100_0000 - 40'h1000;
  localparam logic [PADDR_W-1:0] BITMAP = 40'h00_8810_0003;

  initial begin
    logic [VPN_W-1:0]   vpn;
    logic [PADDR_W-1:0] level1_in_range;
    int                 reads_before;

    error_count = 0;
    pool_next = TABLE_POOL;
    hold = '0;
    hold_bitmap = 0;
    port_stall = 0;
    most_pending = 0;
    pte_reads = 0;
    bitmap_reads = 0;
    range_on = 0;
    csr_cfg = '0;
    itlb_req = '0;
    dtlb_req = '0;
    dtlb_bare = '0;
    commit_ctrl = '0;
    rst_n = 1'b0;
    idle(4);
    rst_n <= 1'b1;
    idle(2);

    // Address space A (ASID 1) and B (ASID 2)
    for (int page = 0; page < 17; page++) begin
      map_page(ROOT_A, VPN_W'(27'h40000 + page), 40'h00_8200_0000 + 40'(page) * 40'h1000);
      map_page(ROOT_B, VPN_W'(27'h40000 + page), 40'h00_8300_0000 + 40'(page) * 40'h1000);
    end
    set_satp(16'd1, ROOT_A);

    // Plain walks, bitmap off: no bitmap read, translated clear
    request(1, 27'h40000);
    wait_fills(1, 27'h40000, 1);
    check_fill(1, 27'h40000, 40'h00_8200_0000, 1'b0, 1'b0, "plain walk");
    request(0, 27'h40001);
    wait_fills(0, 27'h40001, 1);
    check_fill(0, 27'h40001, 40'h00_8200_1000, 1'b0, 1'b0, "plain ITLB walk");
    if (bitmap_reads != 0) fail("bitmap read while the bitmap is off");

    // Two walks in flight at once
    hold = 2'b11;
    fork
      request(1, 27'h40002);
      request(2, 27'h40003);
    join
    idle(20);
    if (most_pending != 2) fail($sformatf("%0d reads in flight, expected two walks", most_pending));
    hold = '0;
    wait_fills(1, 27'h40002, 1);
    wait_fills(1, 27'h40003, 1);
    check_fill(1, 27'h40002, 40'h00_8200_2000, 1'b0, 1'b0, "first of two walks");
    check_fill(1, 27'h40003, 40'h00_8200_3000, 1'b0, 1'b0, "second of two walks");

    // Bitmap on, base not aligned: the bit follows the byte layout
    set_translated(BITMAP, 28'h82004, 1'b1);
    set_translated(BITMAP, 28'h82005, 1'b0);
    set_translated(BITMAP, 28'h8200d, 1'b1);
    csr_cfg.native_enable <= 1'b1;
    csr_cfg.bitmap_base <= BITMAP;
    idle(2);
    request(1, 27'h40004);
    request(2, 27'h40005);
    wait_fills(1, 27'h40004, 1);
    wait_fills(1, 27'h40005, 1);
    check_fill(1, 27'h40004, 40'h00_8200_4000, 1'b1, 1'b0, "translated page");
    check_fill(1, 27'h40005, 40'h00_8200_5000, 1'b0, 1'b0, "untranslated page");
    if (bitmap_reads != 2) fail($sformatf("%0d bitmap reads for two DTLB fills", bitmap_reads));

    // An L2 hit for a DTLB reads the bitmap again; an ITLB fill never reads it
    reads_before = bitmap_reads;
    request(2, 27'h40004);
    wait_fills(1, 27'h40004, 2);
    check_fill(1, 27'h40004, 40'h00_8200_4000, 1'b1, 1'b0, "L2 hit of a translated page");
    request(0, 27'h4000d);
    wait_fills(0, 27'h4000d, 1);
    if (bitmap_reads != reads_before + 1) fail("bitmap read for an ITLB fill, or none for an L2 hit");

    // A DTLB request that joins an ITLB walk still gets the bit
    hold = 2'b11;
    fork
      request(0, 27'h4000c);
    join
    idle(2);
    set_translated(BITMAP, 28'h8200c, 1'b1);
    request(1, 27'h4000c);
    hold = '0;
    wait_fills(1, 27'h4000c, 1);
    check_fill(1, 27'h4000c, 40'h00_8200_c000, 1'b1, 1'b0, "DTLB joining an ITLB walk");

    // Generation change while the bitmap read is out: the bit set meanwhile is seen
    hold_bitmap = 1;
    reads_before = bitmap_reads;
    request(1, 27'h40006);
    for (int cycle = 0; cycle < TIMEOUT && bitmap_reads == reads_before; cycle++) begin
      @(posedge clk);
    end
    idle(4);
    set_translated(BITMAP, 28'h82006, 1'b1);
    csr_cfg.generation <= csr_cfg.generation + 1'b1;
    idle(1);
    hold_bitmap = 0;
    wait_fills(1, 27'h40006, 1);
    check_fill(1, 27'h40006, 40'h00_8200_6000, 1'b1, 1'b0, "bitmap read across a generation change");
    if (bitmap_reads != reads_before + 2) fail("bitmap not read again after the generation change");

    // Error on the bitmap read: the DTLB gets an access fault, the ITLB the page
    memory[ERROR_WORD] = '0;
    csr_cfg.bitmap_base <= ERROR_WORD - 40'(28'h82007 >> 3);
    idle(2);
    request(1, 27'h40007);
    wait_fills(1, 27'h40007, 1);
    check_fill(1, 27'h40007, '0, 1'b0, 1'b1, "bitmap read error");
    request(0, 27'h40007);
    wait_fills(0, 27'h40007, 1);
    check_fill(0, 27'h40007, 40'h00_8200_7000, 1'b0, 1'b0, "ITLB fill beside a bitmap error");
    csr_cfg.bitmap_base <= BITMAP;
    idle(2);

    // Bare-mode requests: identity entries with the bit, never joined with a
    // translated request for the same number
    set_translated(BITMAP, 28'h40010, 1'b1);
    fork
      request(1, 27'h40010, 1'b1);
      request(2, 27'h40010, 1'b0);
    join
    wait_fills(1, 27'h40010, 2);
    begin
      int bare_fills;
      bare_fills = 0;
      foreach (dtlb_fills[i]) begin
        if (dtlb_fills[i].vpn == 27'h40010 && dtlb_fills[i].entry.bare) begin
          bare_fills++;
          if (dtlb_fills[i].entry.ppn != 28'h40010 || !dtlb_fills[i].entry.translated
              || dtlb_fills[i].access_fault || dtlb_fills[i].page_fault) begin
            fail($sformatf("bare fill %p", dtlb_fills[i]));
          end
        end else if (dtlb_fills[i].vpn == 27'h40010
                     && dtlb_fills[i].entry.ppn != 28'h82010) begin
          fail($sformatf("translated fill beside a bare one %p", dtlb_fills[i]));
        end
      end
      if (bare_fills != 1) fail($sformatf("%0d bare fills", bare_fills));
    end
    csr_cfg.native_enable <= 1'b0;
    idle(2);

    // Protection: a level-1 table inside the range ends the walk unread
    level1_in_range = 40'h00_8E00_0000;
    map_page(ROOT_A, 27'h0c0000, 40'h00_8400_0000, level1_in_range);
    range_base = 40'h00_8E00_0000;
    range_limit = 40'h00_8E00_FFFF;
    range_on = 1;
    csr_cfg.tc_base <= range_base;
    csr_cfg.tc_mask <= 40'hFF_FFFF_0000;
    idle(2);
    request(1, 27'h0c0000);
    wait_fills(1, 27'h0c0000, 1);
    check_fill(1, 27'h0c0000, '0, 1'b0, 1'b1, "level-1 table in the range");
    request(0, 27'h0c0000);
    wait_fills(0, 27'h0c0000, 1);
    check_fill(0, 27'h0c0000, '0, 1'b0, 1'b1, "level-1 table in the range, fetch");

    // The root inside the range
    range_base = ROOT_A & ~40'hFFFF;
    range_limit = range_base | 40'hFFFF;
    csr_cfg.tc_base <= range_base;
    idle(2);
    request(2, 27'h40008);
    wait_fills(1, 27'h40008, 1);
    check_fill(1, 27'h40008, '0, 1'b0, 1'b1, "root in the range");
    csr_cfg.tc_mask <= '0;
    range_on = 0;
    idle(2);
    flush_all();

    // satp write without a flush while a walk is out, a second walk for the
    // same page under the new ASID, then a generation change: the restarted
    // walk meets the surviving one and must not walk again
    vpn = 27'h40009;
    hold = 2'b01;
    request(1, vpn);
    idle(6);
    set_satp(16'd2, ROOT_B);
    hold = 2'b11;
    request(2, vpn);
    idle(6);
    csr_cfg.generation <= csr_cfg.generation + 1'b1;
    idle(2);
    hold = 2'b10;
    idle(12);
    hold = '0;
    wait_fills(1, vpn, 1);
    idle(60);
    if (count_fills(1, vpn) != 1) fail($sformatf("%0d DTLB fills for one page", count_fills(1, vpn)));
    begin
      tlb_fill_t fill;
      fill = last_fill(1, vpn);
      if (fill.entry.asid != 16'd2) fail("fill after the satp write not under the new ASID");
    end
    check_fill(1, vpn, 40'h00_8300_9000, 1'b0, 1'b0, "walk restarted after an ASID change");

    // The same with an SFENCE.VMA of another page as the restart
    vpn = 27'h4000a;
    set_satp(16'd1, ROOT_A);
    hold = 2'b11;
    request(1, vpn);
    idle(6);
    set_satp(16'd2, ROOT_B);
    request(2, vpn);
    idle(6);
    hold = '0;
    commit_ctrl.sfence <= 1'b1;
    commit_ctrl.flush.valid <= 1'b1;
    commit_ctrl.flush.vpn <= 27'h7ffff;
    commit_ctrl.flush.asid <= 16'd5;
    @(posedge clk);
    commit_ctrl <= '0;
    wait_fills(1, vpn, 1);
    idle(300);
    if (count_fills(1, vpn) != 1) fail($sformatf("%0d DTLB fills for one page", count_fills(1, vpn)));
    check_fill(1, vpn, 40'h00_8300_a000, 1'b0, 1'b0, "two walks restarting together");

    // A D-cache port that refuses two cycles of three, for PTE and bitmap reads
    set_satp(16'd1, ROOT_A);
    for (int page = 0; page < 4; page++) begin
      map_page(ROOT_A, VPN_W'(27'h40040 + page), 40'h00_8600_0000 + 40'(page) * 40'h1000);
    end
    set_translated(BITMAP, 28'h86001, 1'b1);
    csr_cfg.native_enable <= 1'b1;
    port_stall = 1;
    idle(2);
    fork
      request(1, 27'h40040);
      request(0, 27'h40041);
    join
    request(2, 27'h40042);
    wait_fills(1, 27'h40040, 1);
    wait_fills(0, 27'h40041, 1);
    wait_fills(1, 27'h40042, 1);
    check_fill(1, 27'h40040, 40'h00_8600_0000, 1'b0, 1'b0, "walk on a stalling port");
    check_fill(0, 27'h40041, 40'h00_8600_1000, 1'b0, 1'b0, "fetch walk on a stalling port");
    check_fill(1, 27'h40042, 40'h00_8600_2000, 1'b0, 1'b0, "bitmap read on a stalling port");

    // A bitmap read that finds the port taken by the other walk's PTE read
    for (int offset = 0; offset < 8; offset++) begin
      logic [VPN_W-1:0] other;
      vpn = VPN_W'(27'h40060 + 2 * offset);
      other = vpn + 1'b1;
      map_page(ROOT_A, vpn, 40'h00_8600_0000 + 40'(offset + 4) * 40'h2000);
      map_page(ROOT_A, other, 40'h00_8600_1000 + 40'(offset + 4) * 40'h2000);
      fork
        request(1, vpn);
        begin
          idle(offset);
          request(2, other);
        end
      join
      wait_fills(1, vpn, 1);
      wait_fills(1, other, 1);
      check_fill(1, vpn, 40'h00_8600_0000 + 40'(offset + 4) * 40'h2000, 1'b0, 1'b0,
                 "bitmap read beside a PTE read");
      check_fill(1, other, 40'h00_8600_1000 + 40'(offset + 4) * 40'h2000, 1'b0, 1'b0,
                 "PTE read beside a bitmap read");
    end
    port_stall = 0;
    csr_cfg.native_enable <= 1'b0;
    idle(2);

    // A walk that starts during the sweep of an ASID flush waits for the L2 TLB
    flush_asid('0, 16'd7, 1'b1);
    request(1, 27'h40043);
    wait_fills(1, 27'h40043, 1);
    check_fill(1, 27'h40043, 40'h00_8600_3000, 1'b0, 1'b0, "walk behind an ASID sweep");
    fork
      request(1, 27'h40043);
      flush_asid('0, 16'd1, 1'b1);
    join
    wait_fills(1, 27'h40043, 2);
    check_fill(1, 27'h40043, 40'h00_8600_3000, 1'b0, 1'b0, "walk beside an ASID sweep");

    // A flush of another page one to forty cycles after a walk starts makes
    // it stale in each of its states in turn; it restarts and fills once
    for (int delay = 0; delay < 40; delay++) begin
      vpn = VPN_W'(27'h40300 + delay);
      map_page(ROOT_A, vpn, 40'h00_8700_0000 + 40'(delay) * 40'h1000);
      fork
        request(1, vpn);
        begin
          idle(delay + 1);
          flush_asid(27'h7ffff, 16'd5, 1'b0);
        end
      join
      wait_fills(1, vpn, 1);
      idle(8);
      if (count_fills(1, vpn) != 1) fail($sformatf("%0d DTLB fills for one page", count_fills(1, vpn)));
      check_fill(1, vpn, 40'h00_8700_0000 + 40'(delay) * 40'h1000, 1'b0, 1'b0, "walk behind a flush");
    end

    // Two walks of one page under two ASIDs, the second started up to five
    // cycles later, then a generation change swept over their states: either
    // may hand its requesters to the other, and every fill must carry the
    // translation of its own ASID
    for (int gap = 0; gap < 6; gap++) begin
      for (int delay = 0; delay < 40; delay++) begin
        logic [PPN_W-1:0] offset;
        offset = PPN_W'(gap * 40 + delay);
        vpn = VPN_W'(27'h40400) + VPN_W'(offset);
        map_page(ROOT_A, vpn, 40'h00_8C00_0000 + {offset, 12'h000});
        map_page(ROOT_B, vpn, 40'h00_8D00_0000 + {offset, 12'h000});
        set_satp(16'd1, ROOT_A);
        request(1, vpn);
        set_satp(16'd2, ROOT_B);
        fork
          begin
            idle(gap);
            request(2, vpn);
          end
          begin
            idle(delay);
            csr_cfg.generation <= csr_cfg.generation + 1'b1;
          end
        join
        idle(60);
        foreach (dtlb_fills[i]) begin
          if (dtlb_fills[i].vpn == vpn
              && (dtlb_fills[i].access_fault || dtlb_fills[i].page_fault
                  || dtlb_fills[i].entry.ppn != (dtlb_fills[i].entry.asid == 16'd1
                                                 ? 28'h8c000 : 28'h8d000) + offset)) begin
            fail($sformatf("fill of VPN %h under ASID %0d with PPN %h", vpn,
                           dtlb_fills[i].entry.asid, dtlb_fills[i].entry.ppn));
          end
        end
        if (last_fill(1, vpn).entry.asid != 16'd2) fail("no fill under the ASID of the second walk");
      end
    end

    // The same with the first walk's PTE read held for a while, so that the
    // change finds the two walks in every pair of states
    for (int release_at = 0; release_at < 8; release_at++) begin
      for (int delay = 0; delay < 36; delay++) begin
        logic [PPN_W-1:0] offset;
        offset = PPN_W'(release_at * 36 + delay);
        vpn = VPN_W'(27'h40100) + VPN_W'(offset);
        map_page(ROOT_A, vpn, 40'h00_8A00_0000 + {offset, 12'h000});
        map_page(ROOT_B, vpn, 40'h00_8B00_0000 + {offset, 12'h000});
        set_satp(16'd1, ROOT_A);
        hold = 2'b01;
        request(1, vpn);
        set_satp(16'd2, ROOT_B);
        fork
          request(2, vpn);
          begin
            idle(delay);
            csr_cfg.generation <= csr_cfg.generation + 1'b1;
          end
          begin
            idle(release_at);
            hold = '0;
          end
        join
        idle(60);
        foreach (dtlb_fills[i]) begin
          if (dtlb_fills[i].vpn == vpn
              && (dtlb_fills[i].access_fault || dtlb_fills[i].page_fault
                  || dtlb_fills[i].entry.ppn != (dtlb_fills[i].entry.asid == 16'd1
                                                 ? 28'h8a000 : 28'h8b000) + offset)) begin
            fail($sformatf("fill of VPN %h under ASID %0d with PPN %h", vpn,
                           dtlb_fills[i].entry.asid, dtlb_fills[i].entry.ppn));
          end
        end
        if (last_fill(1, vpn).entry.asid != 16'd2) fail("no fill under the ASID of the second walk");
      end
    end

    $display("mmu_tb: %0d PTE reads, %0d bitmap reads, %0d DTLB and %0d ITLB fills",
             pte_reads, bitmap_reads, dtlb_fills.size(), itlb_fills.size());
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
    end
    $finish;
  end

  initial begin
    #(TIMEOUT * 200);
    $error("mmu_tb: time-out");
    $finish;
  end

endmodule
