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

  initial begin
    for (int i = 0; i < 8; i++) begin
      resolved[i] = 0;
      mispredicted[i] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && int_bpu_update.valid && lod_tb_pkg::measuring) begin
      resolved[int'(int_bpu_update.kind)]++;
      if (int_bpu_update.mispredict) begin
        mispredicted[int'(int_bpu_update.kind)]++;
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
  end

endmodule

bind lod_bpu lod_tb_branch_monitor u_branch_monitor (
  .clk            (clk),
  .rst_n          (rst_n),
  .int_bpu_update (int_bpu_update)
);
