// Self-test of the AXI memory model and device, driven by a small master BFM
/* verilator lint_off BLKSEQ */ // testbench processes update their own bookkeeping at once
/* verilator lint_off PROCASSINIT */ // testbench variables start from their declared values
/* verilator lint_off UNUSEDSIGNAL */ // models read only the fields they check
/* verilator lint_off SYNCASYNCNET */ // the bench samples its own reset in clocked checks
module lod_tb_mem_selftest;
  import lod_tb_pkg::*;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  logic         axi_awvalid = 1'b0;
  logic         axi_awready;
  logic [3:0]   axi_awid = '0;
  logic [39:0]  axi_awaddr = '0;
  logic [7:0]   axi_awlen = '0;
  logic [2:0]   axi_awsize = '0;
  logic         axi_wvalid = 1'b0;
  logic         axi_wready;
  logic [127:0] axi_wdata = '0;
  logic [15:0]  axi_wstrb = '0;
  logic         axi_wlast = 1'b0;
  logic         axi_bvalid;
  logic         axi_bready = 1'b0;
  logic [3:0]   axi_bid;
  logic [1:0]   axi_bresp;
  logic         axi_arvalid = 1'b0;
  logic         axi_arready;
  logic [3:0]   axi_arid = '0;
  logic [39:0]  axi_araddr = '0;
  logic [7:0]   axi_arlen = '0;
  logic [2:0]   axi_arsize = '0;
  logic         axi_rvalid;
  logic         axi_rready = 1'b0;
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
  logic         m_software_irq;
  logic         m_external_irq;
  logic         s_external_irq;
  logic         exit_valid;
  logic [63:0]  exit_code;
  int unsigned  data_reads_outstanding;

  typedef struct {
    logic [39:0] addr;
    logic [7:0]  len;
    logic [1:0]  resp;
  } expect_t;

  bit [127:0]  shadow [bit [35:0]];
  expect_t     expected [16][$];
  int          errors = 0;
  int          beats_seen = 0;
  int          bursts_seen = 0;
  int          out_of_order = 0;
  int          b_seen = 0;
  int          b_errors_seen = 0;
  int          last_r_id = -1;
  logic [63:0] device_data = '0;
  int          r_beat [16];
  logic [1:0]  b_expected [16][$];

  always #5 clk = ~clk;

  lod_tb_axi_mem #(
    .IMAGE_WORDS (4096)
  ) u_memory (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .axi_awvalid            (axi_awvalid),
    .axi_awready            (axi_awready),
    .axi_awid               (axi_awid),
    .axi_awaddr             (axi_awaddr),
    .axi_awlen              (axi_awlen),
    .axi_awsize             (axi_awsize),
    .axi_awburst            (2'b01),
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
    .axi_arburst            (2'b01),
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
    .time_value       (64'd0),
    .runahead_enter   (1'b0),
    .runahead_active  (1'b0),
    .data_refills_open (data_reads_outstanding),
    .dev_read_valid   (dev_read_valid),
    .dev_read_offset  (dev_read_offset),
    .dev_read_data    (dev_read_data),
    .dev_write_valid  (dev_write_valid),
    .dev_write_offset (dev_write_offset),
    .dev_write_data   (dev_write_data),
    .dev_write_strb   (dev_write_strb),
    .m_software_irq   (m_software_irq),
    .m_external_irq   (m_external_irq),
    .s_external_irq   (s_external_irq),
    .exit_valid       (exit_valid),
    .exit_code        (exit_code)
  );

  function automatic bit [127:0] shadow_read(logic [39:0] address);
    bit [35:0] index = address[39:4];
    return shadow.exists(index) ? shadow[index] : '0;
  endfunction

  function automatic bit in_slverr(logic [39:0] address);
    return address >= 40'h00_9000_0000 && address < 40'h00_9000_1000;
  endfunction

  // The BFM drives and samples at the falling edge, so nothing it does races
  // the model at the rising edge that takes the handshake.
  task automatic wait_handshake(int channel);
    bit ready;
    do begin
      ready = channel == 0 ? axi_arready : channel == 1 ? axi_awready : axi_wready;
      @(negedge clk);
    end while (!ready);
  endtask

  // Master channels
  task automatic send_ar(logic [3:0] id, logic [39:0] address, logic [7:0] len, logic [2:0] size,
                         logic [1:0] resp);
    expect_t item;
    item.addr = address;
    item.len = len;
    item.resp = resp;
    expected[id].push_back(item);
    axi_arvalid = 1'b1;
    axi_arid = id;
    axi_araddr = address;
    axi_arlen = len;
    axi_arsize = size;
    wait_handshake(0);
    axi_arvalid = 1'b0;
  endtask

  task automatic send_write(logic [3:0] id, logic [39:0] address, logic [7:0] len,
                            logic [2:0] size, logic [127:0] data [], logic [15:0] strb,
                            logic [1:0] resp);
    b_expected[id].push_back(resp);
    axi_awvalid = 1'b1;
    axi_awid = id;
    axi_awaddr = address;
    axi_awlen = len;
    axi_awsize = size;
    wait_handshake(1);
    axi_awvalid = 1'b0;
    for (int beat = 0; beat <= int'(len); beat++) begin
      axi_wvalid = 1'b1;
      axi_wdata = data[beat];
      axi_wstrb = strb;
      axi_wlast = beat == int'(len);
      wait_handshake(2);
      if (resp == 2'b00 && is_memory(address)) begin
        bit [35:0] index = address[39:4] + 36'(beat);
        bit [127:0] word = shadow_read({index, 4'h0});
        for (int i = 0; i < 16; i++) begin
          if (strb[i]) begin
            word[i*8+:8] = data[beat][i*8+:8];
          end
        end
        shadow[index] = word;
      end
    end
    axi_wvalid = 1'b0;
  endtask

  // Response checkers with random ready
  always @(posedge clk) begin
    axi_rready <= $urandom_range(3) != 0;
    axi_bready <= $urandom_range(3) != 0;
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) begin
        r_beat[i] = 0;
      end
    end else begin
      if (axi_rvalid && axi_rready) begin
        expect_t item;
        if (expected[axi_rid].size() == 0) begin
          $error("selftest: R beat on ID %0d with nothing outstanding", axi_rid);
          errors++;
        end else begin
          item = expected[axi_rid][0];
          if (axi_rresp != item.resp) begin
            $error("selftest: ID %0d response %0d, expected %0d", axi_rid, axi_rresp, item.resp);
            errors++;
          end else if (item.resp == 2'b00 && is_memory(item.addr)) begin
            automatic logic [39:0] address = {item.addr[39:4], 4'h0} + 40'(r_beat[axi_rid] * 16);
            if (axi_rdata != shadow_read(address)) begin
              $error("selftest: ID %0d read %h at %h, expected %h", axi_rid, axi_rdata, address,
                     shadow_read(address));
              errors++;
            end
          end
          if (axi_rlast != (r_beat[axi_rid] == int'(item.len))) begin
            $error("selftest: RLAST wrong on ID %0d", axi_rid);
            errors++;
          end
          if (axi_rid == 4'd13) begin
            device_data = axi_rdata[63:0];
          end
          beats_seen++;
          r_beat[axi_rid]++;
          if (axi_rlast) begin
            void'(expected[axi_rid].pop_front());
            r_beat[axi_rid] = 0;
            bursts_seen++;
          end
        end
      end
      if (axi_bvalid && axi_bready) begin
        if (b_expected[axi_bid].size() == 0) begin
          $error("selftest: B on ID %0d with nothing outstanding", axi_bid);
          errors++;
        end else begin
          automatic logic [1:0] resp = b_expected[axi_bid].pop_front();
          if (resp != axi_bresp) begin
            $error("selftest: B on ID %0d response %0d, expected %0d", axi_bid, axi_bresp, resp);
            errors++;
          end
          if (resp != 2'b00) begin
            b_errors_seen++;
          end
          b_seen++;
        end
      end
    end
  end

  // Responses arriving out of issue order across IDs
  int unsigned issue_stamp [16][$];
  int unsigned stamp = 0;
  int unsigned last_done_stamp = 0;
  always @(posedge clk) begin
    if (rst_n && axi_arvalid && axi_arready) begin
      issue_stamp[axi_arid].push_back(stamp++);
    end
    if (rst_n && axi_rvalid && axi_rready && axi_rlast && issue_stamp[axi_rid].size() != 0) begin
      automatic int unsigned done = issue_stamp[axi_rid].pop_front();
      if (done < last_done_stamp) begin
        out_of_order++;
      end
      last_done_stamp = done;
    end
  end

  task automatic wait_idle();
    int idle = 0;
    while (idle < 20000) begin
      bit busy = 0;
      for (int i = 0; i < 16; i++) begin
        if (expected[i].size() != 0 || b_expected[i].size() != 0) begin
          busy = 1;
        end
      end
      if (!busy) begin
        break;
      end
      @(negedge clk);
      idle++;
    end
    if (idle >= 20000) begin
      for (int i = 0; i < 16; i++) begin
        if (expected[i].size() != 0 || b_expected[i].size() != 0) begin
          $display("selftest: ID %0d has %0d reads and %0d writes outstanding, model %0d/%0d",
                   i, expected[i].size(), b_expected[i].size(), u_memory.read_queue[i].size(),
                   u_memory.b_queue[i].size());
        end
      end
      $display("selftest: model AW %0d W %0d, %0d reads accepted, %0d beats seen", u_memory.aw_queue.size(),
               u_memory.w_queue.size(), u_memory.reads_accepted, beats_seen);
      $error("selftest: responses still outstanding");
      errors++;
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    axi_arvalid = 1'b0;
    axi_awvalid = 1'b0;
    axi_wvalid = 1'b0;
    for (int i = 0; i < 16; i++) begin
      expected[i].delete();
      b_expected[i].delete();
      issue_stamp[i].delete();
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
  endtask

  initial begin
    logic [127:0] line [];
    logic [127:0] single [];
    line = new[4];
    single = new[1];
    apply_reset();

    // Lines and narrow writes, then reads on several IDs
    for (int n = 0; n < 60; n++) begin
      automatic logic [39:0] address = TB_MEMORY_BASE + 40'({$urandom_range(255), 6'b0});
      for (int b = 0; b < 4; b++) begin
        line[b] = {$urandom, $urandom, $urandom, $urandom};
      end
      send_write(4'd0, address, 8'd3, 3'd4, line, 16'hffff, 2'b00);
      single[0] = {$urandom, $urandom, $urandom, $urandom};
      address = address + 40'({$urandom_range(3), 4'h0}) + 40'(8 * $urandom_range(1));
      send_write(4'd1, address, 8'd0, 3'd3, single,
                 address[3] ? 16'hff00 : 16'h00ff, 2'b00);
    end
    wait_idle();
    for (int n = 0; n < 200; n++) begin
      automatic logic [39:0] address = TB_MEMORY_BASE + 40'({$urandom_range(255), 6'b0});
      send_ar(4'($urandom_range(2, 9)), address, 8'd3, 3'd4, 2'b00);
    end
    wait_idle();

    // Error ranges and unmapped device space
    send_ar(4'd3, 40'h00_9000_0040, 8'd3, 3'd4, 2'b10);
    single[0] = '1;
    send_write(4'd0, 40'h00_9000_0080, 8'd0, 3'd3, single, 16'h00ff, 2'b10);
    send_ar(4'd13, 40'h00_2000_0000, 8'd0, 3'd3, 2'b11);
    wait_idle();

    // Counting register returns one more on every read
    send_ar(4'd13, TB_DEVICE_BASE + 40'(DEV_COUNTER), 8'd0, 3'd3, 2'b00);
    send_ar(4'd13, TB_DEVICE_BASE + 40'(DEV_COUNTER), 8'd0, 3'd3, 2'b00);
    wait_idle();
    if (u_device.counter != 64'd2) begin
      $error("selftest: counter %0d after two reads", u_device.counter);
      errors++;
    end
    if (u_device.read_count != 64'd2 || u_device.read_log[23:0] != {DEV_COUNTER, DEV_COUNTER}) begin
      $error("selftest: read count %0d, log %h after two reads", u_device.read_count, u_device.read_log);
      errors++;
    end

    // Open data refills and the access log. Two refills of lines not read
    // before are still out at the read, and the log holds a write, then the read.
    single[0] = {64'd0, 64'd7};
    send_write(4'd1, TB_DEVICE_BASE + 40'(DEV_SCRATCH), 8'd0, 3'd3, single, 16'h00ff, 2'b00);
    wait_idle();
    send_ar(4'd2, TB_MEMORY_BASE + 40'h8000, 8'd3, 3'd4, 2'b00);
    send_ar(4'd3, TB_MEMORY_BASE + 40'h8040, 8'd3, 3'd4, 2'b00);
    send_ar(4'd13, TB_DEVICE_BASE + 40'(DEV_OPEN_REFILLS), 8'd0, 3'd3, 2'b00);
    wait_idle();
    if (device_data != 64'd2 || u_device.access_log[31:0] != {4'h8, DEV_SCRATCH, 4'h0, DEV_OPEN_REFILLS}) begin
      $error("selftest: %0d open refills read, access log %h", device_data, u_device.access_log);
      errors++;
    end

    // Interrupt line raised by a register write
    single[0] = {64'd1, 64'd0};
    send_write(4'd1, TB_DEVICE_BASE + 40'(DEV_MEIP), 8'd0, 3'd3, single, 16'hff00, 2'b00);
    wait_idle();
    if (!m_external_irq) begin
      $error("selftest: external interrupt line not raised");
      errors++;
    end

    // Reset with reads outstanding: nothing may come back afterwards
    for (int n = 0; n < 6; n++) begin
      send_ar(4'($urandom_range(2, 9)), TB_MEMORY_BASE + 40'({n, 6'b0}), 8'd3, 3'd4, 2'b00);
    end
    apply_reset();
    repeat (200) @(negedge clk);
    if (m_external_irq) begin
      $error("selftest: interrupt line survived reset");
      errors++;
    end

    // Data written before the reset is still there
    for (int n = 0; n < 20; n++) begin
      send_ar(4'd2, TB_MEMORY_BASE + 40'({$urandom_range(255), 6'b0}), 8'd3, 3'd4, 2'b00);
    end
    wait_idle();

    // Exit register
    single[0] = {64'd0, 64'd0};
    send_write(4'd1, TB_DEVICE_BASE + 40'(DEV_EXIT), 8'd0, 3'd3, single, 16'h00ff, 2'b00);
    wait_idle();
    repeat (5) @(negedge clk);
    if (!exit_valid) begin
      $error("selftest: exit register did not end the test");
      errors++;
    end

    $display("selftest: %0d beats, %0d bursts, %0d out of order, %0d write responses (%0d errors)",
             beats_seen, bursts_seen, out_of_order, b_seen, b_errors_seen);
    if (out_of_order == 0) begin
      $error("selftest: no response was reordered across IDs");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
