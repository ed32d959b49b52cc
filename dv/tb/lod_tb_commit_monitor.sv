// Commit monitor, bound into lod_commit: writes the commit log and measures windows
//
// Each retired guest instruction becomes one line in the shape of the reference
// simulator's commit log: privilege, PC and the x and f registers it wrote.
// Register data is taken in the cycle the bundle writes at W; the retire report
// may come in that cycle or the next, so the last written bundle is kept.
/* verilator lint_off BLKSEQ */ // testbench processes update their own bookkeeping at once
/* verilator lint_off PROCASSINIT */ // testbench variables start from their declared values
/* verilator lint_off UNUSEDSIGNAL */ // models read only the fields they check
module lod_tb_commit_monitor
  import lod_pkg::*;
(
  input  logic           clk,
  input  logic           rst_n,
  input  w_bundle_t      issue_commit_w,
  input  commit_ctrl_t   commit_issue_ctrl,
  input  retire_t        commit_retire,
  input  runahead_ctrl_t runahead_ctrl
);

  typedef struct {
    logic             valid;
    logic [XLEN-1:0]  pc;
    logic [XLEN-1:0]  pc_second;
    logic [XLEN-1:0]  pc_next;
    reg_write_t [NUM_SLOTS-1:0] writes;
  } written_t;

  int          log_file = 0;
  string       log_name;
  logic [63:0] window_begin_pc = '1;
  logic [63:0] window_end_pc = '1;
  bit          window_open = 0;
  bit          window_done = 0;
  longint      cycle = 0;
  longint      window_cycle = 0;
  longint      window_instructions = 0;
  longint      window_taken = 0;
  longint      window_pairs = 0;
  longint      retired = 0;
  longint      traps = 0;
  longint      runahead_episodes = 0;
  logic [63:0] previous_pc_next = '1;
  written_t    last_written;
  bit          in_reset = 1'b0;

  initial begin
    if ($value$plusargs("commit_log=%s", log_name)) begin
      log_file = $fopen(log_name, "w");
    end
    void'($value$plusargs("window_begin=%h", window_begin_pc));
    void'($value$plusargs("window_end=%h", window_end_pc));
    last_written.valid = 0;
  end

  function automatic written_t capture();
    written_t result;
    result.valid = 1;
    result.pc = issue_commit_w.pc;
    result.pc_second = issue_commit_w.pc_second;
    result.pc_next = issue_commit_w.pc_next;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      result.writes[s] = issue_commit_w.writes[s];
      result.writes[s].valid = issue_commit_w.writes[s].valid && commit_issue_ctrl.write_mask[s];
      if (s == int'(SLOT_ALU0) && commit_issue_ctrl.csr_rd_valid) begin
        result.writes[s].data = commit_issue_ctrl.csr_rdata;
      end
    end
    return result;
  endfunction

  // Register names padded as the reference prints them
  function automatic string register_name(string prefix, logic [REG_W-1:0] number);
    string name = $sformatf("%s%0d", prefix, number);
    return name.len() < 3 ? {name, " "} : name;
  endfunction

  function automatic string write_text(written_t bundle, logic seq);
    string text = "";
    for (int s = 0; s < NUM_SLOTS; s++) begin
      reg_write_t write = bundle.writes[s];
      if (write.valid && write.seq == seq) begin
        if (write.rd_type == RT_INT && write.rd != '0) begin
          text = {text, " ", register_name("x", write.rd), $sformatf(" 0x%016h", write.data)};
        end else if (write.rd_type == RT_FP) begin
          text = {text, " ", register_name("f", write.rd), $sformatf(" 0x%016h", write.data)};
        end
      end
    end
    return text;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      last_written.valid <= 0;
      if (log_file != 0 && !in_reset && retired != 0) begin
        $fdisplay(log_file, "# reset at cycle %0d", cycle);
      end
      in_reset <= 1'b1;
      previous_pc_next <= '1;
    end else begin
      written_t current;
      automatic bit w_writes = issue_commit_w.valid && issue_commit_w.complete && !commit_issue_ctrl.w_hold;
      in_reset <= 1'b0;
      cycle++;
      current.valid = 0;
      if (w_writes) begin
        current = capture();
        last_written <= current;
      end

      if (runahead_ctrl.enter) begin
        runahead_episodes++;
        if (log_file != 0) begin
          $fdisplay(log_file, "# runahead enter at cycle %0d", cycle);
        end
      end

      if (commit_retire.valid) begin
        written_t bundle;
        if (current.valid && current.pc == commit_retire.pc) begin
          bundle = current;
        end else if (last_written.valid && last_written.pc == commit_retire.pc) begin
          bundle = last_written;
        end else begin
          bundle.valid = 0;
        end

        if (commit_retire.trap) begin
          traps++;
          if (log_file != 0) begin
            $fdisplay(log_file, "# trap pc 0x%016h cause %0d interrupt %0d tval 0x%016h",
                      commit_retire.pc, commit_retire.cause, commit_retire.is_interrupt,
                      commit_retire.tval);
          end
        end
        if (commit_retire.rollback && log_file != 0) begin
          $fdisplay(log_file, "# rollback to 0x%016h", commit_retire.pc);
        end

        if (commit_retire.native) begin
          if (commit_retire.commit_point && log_file != 0) begin
            $fdisplay(log_file, "# native commit 0x%016h guest count %0d",
                      commit_retire.pc, commit_retire.native_count);
          end
        end else if (commit_retire.guest_count != 0 && !commit_retire.rollback) begin
          if (!bundle.valid) begin
            $error("monitor: retire at 0x%h without a W write of that bundle", commit_retire.pc);
          end else begin
            if (log_file != 0) begin
              $fdisplay(log_file, "core   0: %0d 0x%016h%s", commit_retire.priv, bundle.pc,
                        write_text(bundle, 1'b0));
              if (commit_retire.guest_count == 2'd2) begin
                $fdisplay(log_file, "core   0: %0d 0x%016h%s", commit_retire.priv,
                          bundle.pc_second, write_text(bundle, 1'b1));
              end
            end

            // Measurement window
            if (!window_open && !window_done
                && (bundle.pc == window_begin_pc
                    || (commit_retire.guest_count == 2'd2 && bundle.pc_second == window_begin_pc))) begin
              window_open = 1;
              lod_tb_pkg::measuring = 1;
              window_cycle = cycle;
              window_instructions = 0;
              window_taken = 0;
              window_pairs = 0;
            end else if (window_open) begin
              window_instructions += longint'(commit_retire.guest_count);
              if (commit_retire.guest_count == 2'd2) begin
                window_pairs++;
              end
              if (bundle.pc != previous_pc_next) begin
                window_taken++;
              end
              if (bundle.pc == window_end_pc
                  || (commit_retire.guest_count == 2'd2 && bundle.pc_second == window_end_pc)) begin
                window_open = 0;
                lod_tb_pkg::measuring = 0;
                window_done = 1;
                window_cycle = cycle - window_cycle;
              end
            end
            previous_pc_next <= bundle.pc_next;
          end
          retired += longint'(commit_retire.guest_count);
        end
      end
    end
  end

  // Cover points
  localparam int unsigned NUM_COVERED_CAUSES = 12;
  localparam logic [CAUSE_W-1:0] COVERED_CAUSES [NUM_COVERED_CAUSES] = '{
    6'd1, 6'd2, 6'd3, 6'd4, 6'd5, 6'd6, 6'd7, 6'd8, 6'd9, 6'd11, 6'd13, 6'd15
  };
  localparam int unsigned NUM_COVERED_INTERRUPTS = 5;
  localparam logic [CAUSE_W-1:0] COVERED_INTERRUPTS [NUM_COVERED_INTERRUPTS] = '{
    6'd3, 6'd5, 6'd7, 6'd9, 6'd11
  };

  for (genvar i = 0; i < NUM_COVERED_CAUSES; i++) begin : g_cover_exception
    c_exception: cover property (@(posedge clk) disable iff (!rst_n)
      commit_retire.valid && commit_retire.trap && !commit_retire.is_interrupt
      && commit_retire.cause == COVERED_CAUSES[i]);
  end
  for (genvar i = 0; i < NUM_COVERED_INTERRUPTS; i++) begin : g_cover_interrupt
    c_interrupt: cover property (@(posedge clk) disable iff (!rst_n)
      commit_retire.valid && commit_retire.trap && commit_retire.is_interrupt
      && commit_retire.cause == COVERED_INTERRUPTS[i]);
  end
  c_pair: cover property (@(posedge clk) disable iff (!rst_n)
    commit_retire.valid && commit_retire.guest_count == 2'd2);
  c_pair_second_faults: cover property (@(posedge clk) disable iff (!rst_n)
    commit_retire.valid && commit_retire.trap && !commit_retire.is_interrupt
    && commit_retire.guest_count == 2'd1);
  c_user: cover property (@(posedge clk) disable iff (!rst_n)
    commit_retire.valid && commit_retire.priv == PRIV_U);
  c_supervisor: cover property (@(posedge clk) disable iff (!rst_n)
    commit_retire.valid && commit_retire.priv == PRIV_S);
  c_w_held: cover property (@(posedge clk) disable iff (!rst_n)
    issue_commit_w.valid && issue_commit_w.complete && commit_issue_ctrl.w_hold);
  c_w_waits: cover property (@(posedge clk) disable iff (!rst_n)
    issue_commit_w.valid && !issue_commit_w.complete [*20]);
  c_csr_read: cover property (@(posedge clk) disable iff (!rst_n)
    commit_retire.valid && commit_issue_ctrl.csr_rd_valid);
  c_runahead: cover property (@(posedge clk) disable iff (!rst_n) runahead_ctrl.enter);
  c_runahead_interrupt: cover property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.active && commit_retire.valid && commit_retire.is_interrupt);

  // Called by the bench at the end of the test
  function automatic void report();
    $display("monitor: %0d guest instructions retired, %0d traps, %0d runahead episodes",
             retired, traps, runahead_episodes);
    if (window_done) begin
      $display("window: instructions %0d cycles %0d taken %0d pairs %0d", window_instructions,
               window_cycle, window_taken, window_pairs);
    end else if (window_begin_pc != '1) begin
      $display("window: not closed");
    end
    if (log_file != 0) begin
      $fflush(log_file);
    end
  endfunction

  final begin
    if (log_file != 0) begin
      $fclose(log_file);
    end
  end

endmodule

bind lod_commit lod_tb_commit_monitor u_commit_monitor (
  .clk               (clk),
  .rst_n             (rst_n),
  .issue_commit_w    (issue_commit_w),
  .commit_issue_ctrl (commit_issue_ctrl),
  .commit_retire     (commit_retire),
  .runahead_ctrl     (runahead_ctrl)
);
