// Write register: the writes of the bundle that left W, for the files in WR
module lod_issue_wr
  import lod_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  reg_write_t [NUM_SLOTS-1:0]  register_write_w,
  output reg_write_t [NUM_SLOTS-1:0]  register_write_wr
);

  reg_write_t [NUM_SLOTS-1:0] writes;
  reg_write_t [NUM_SLOTS-1:0] writes_q;

  // Only the last slot that writes a register keeps its entry. Two writes of
  // one register make an illegal bundle, so this changes nothing that retires,
  // but it lets every reader select an entry without priority.
  always_comb begin
    writes = register_write_w;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      for (int m = k + 1; m < NUM_SLOTS; m++) begin
        if (register_write_w[m].valid && register_write_w[m].rd_type == register_write_w[k].rd_type &&
            register_write_w[m].rd == register_write_w[k].rd) begin
          writes[k].valid = 1'b0;
        end
      end
    end
  end

  // Never killed, because the bundle has retired
  for (genvar k = 0; k < NUM_SLOTS; k++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writes_q[k].valid <= 1'b0;
      end else begin
        writes_q[k].valid <= writes[k].valid;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writes_q[k].seq <= 1'b0;
        writes_q[k].rd_type <= RT_NONE;
        writes_q[k].rd <= '0;
        writes_q[k].data <= '0;
        writes_q[k].data_invalid <= 1'b0;
      end else if (writes[k].valid) begin
        writes_q[k].seq <= writes[k].seq;
        writes_q[k].rd_type <= writes[k].rd_type;
        writes_q[k].rd <= writes[k].rd;
        writes_q[k].data <= writes[k].data;
        writes_q[k].data_invalid <= writes[k].data_invalid;
      end
    end
  end

  assign register_write_wr = writes_q;

endmodule
