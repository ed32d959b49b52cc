// Branch monitor, bound into lod_bpu: counts resolved control transfers and
// their mispredicts by kind inside the measurement window
/* verilator lint_off UNUSEDSIGNAL */ // the monitor reads only the update port
module lod_tb_branch_monitor
  import lod_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  input  bpu_update_t int_bpu_update
);

  longint resolved [8];
  longint mispredicted [8];

  // Returns whose PC lies in [returns_low, returns_high) may mispredict; the
  // others are counted apart
  logic [63:0] returns_low = '0;
  logic [63:0] returns_high = '0;
  bit          returns_range = 0;
  longint      returns_outside = 0;
  longint      native_returns = 0;
  longint      native_returns_mispredicted = 0;

  initial begin
    for (int i = 0; i < 8; i++) begin
      resolved[i] = 0;
      mispredicted[i] = 0;
    end
    returns_range = $value$plusargs("returns_low=%h", returns_low)
                    && $value$plusargs("returns_high=%h", returns_high);
  end

  always @(posedge clk) begin
    if (rst_n && int_bpu_update.valid && lod_tb_pkg::measuring) begin
      resolved[int'(int_bpu_update.kind)]++;
      if (int_bpu_update.native && int_bpu_update.kind == CT_RETURN) begin
        native_returns++;
        native_returns_mispredicted += int_bpu_update.mispredict ? 1 : 0;
      end
      if (int_bpu_update.mispredict) begin
        mispredicted[int'(int_bpu_update.kind)]++;
        if (returns_range && int_bpu_update.kind == CT_RETURN
            && !(int_bpu_update.pc >= returns_low && int_bpu_update.pc < returns_high)) begin
          returns_outside++;
          if (returns_outside <= 4) begin
            $display("branches: return mispredicted outside the range at %h, target %h", int_bpu_update.pc,
                     int_bpu_update.target);
          end
        end
        if (mispredicted[int'(int_bpu_update.kind)] <= 4) begin
          $display("branches: mispredicted %s at %h, target %h", int_bpu_update.kind.name(),
                   int_bpu_update.pc, int_bpu_update.target);
        end
      end
    end
  end

  final begin
    $display("branches: branch %0d/%0d jal %0d/%0d jalr %0d/%0d call %0d/%0d return %0d/%0d mispredicted/resolved in the window",
             mispredicted[CT_BRANCH], resolved[CT_BRANCH], mispredicted[CT_JAL], resolved[CT_JAL],
             mispredicted[CT_JALR], resolved[CT_JALR], mispredicted[CT_CALL], resolved[CT_CALL],
             mispredicted[CT_RETURN], resolved[CT_RETURN]);
    $display("branches: native return %0d/%0d mispredicted/resolved in the window", native_returns_mispredicted,
             native_returns);
    $display("branches: exit %0d/%0d exit return %0d/%0d mispredicted/resolved in the window",
             mispredicted[CT_EXIT], resolved[CT_EXIT], mispredicted[CT_EXIT_RETURN], resolved[CT_EXIT_RETURN]);
    if (returns_range) begin
      $display("branches: %0d return mispredicts outside %h to %h", returns_outside, returns_low, returns_high);
    end
  end

endmodule

bind lod_bpu lod_tb_branch_monitor u_branch_monitor (
  .clk            (clk),
  .rst_n          (rst_n),
  .int_bpu_update (int_bpu_update)
);
