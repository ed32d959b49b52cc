// Prediction records, mispredict repair and predictor training
//
// Every block that fetch accepts gets a record of what its prediction was built
// from, and the block's meta names the record. When a control transfer
// resolves, the record gives the history to repair in the same cycle, and one
// cycle later the training step turns it into array writes. The writes wait
// in a small queue for cycles when F1 reads nothing. Writes that would change
// nothing are never queued, and a full queue drops new ones.
module lod_bpu_update
  import lod_pkg::*;
  import lod_bpu_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  // Record allocation in F2
  input  logic                          record_write_f2,
  input  pred_record_t                  record_data_f2,
  output meta_fields_t                  record_meta_f2,

  // Resolution from E4
  input  bpu_update_t                   int_bpu_update,
  input  logic                          runahead_active,

  // History repair and the return stack ring position of the resolved block
  output logic                          repair_valid,
  output logic [GHIST_W-1:0]            repair_ghist,
  output logic                          resolve_ras_valid,
  output logic [RAS_RING_PTR_W-1:0]     resolve_ras_alloc,

  // Return stack checkpoint of a block redirected at decode
  input  bpu_meta_t                     decode_meta,
  output logic                          decode_record_ok,
  output ras_checkpoint_t               decode_ras,

  // Array writes
  output logic [WRITE_QUEUE_PTR_W:0]    write_queue_count,
  output logic                          write_queue_full,
  output logic                          write_valid,
  output bpu_write_t                    write_request,
  input  logic                          write_done,

  // Native conditional branch at the training step, for the flip detector
  output logic                          branch_valid,
  output logic [XLEN-1:0]               branch_address,
  output logic                          branch_predicted_taken
);

  // Record buffer
  pred_record_t [REC_ENTRIES-1:0]   record_q;
  logic [REC_ENTRIES-1:0]           record_valid_q;
  logic [REC_INDEX_W-1:0]           record_index_q;
  logic [REC_LAP_W-1:0]             record_lap_q;

  assign record_meta_f2 = '{reserved: '0, lap: record_lap_q, index: record_index_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
      record_valid_q <= '0;
      record_index_q <= '0;
      record_lap_q <= '0;
    end else if (record_write_f2) begin
      record_q[record_index_q] <= record_data_f2;
      record_valid_q[record_index_q] <= 1'b1;
      record_index_q <= record_index_q + 1'b1;
      if (record_index_q == REC_INDEX_W'(REC_ENTRIES - 1)) begin
        record_lap_q <= record_lap_q + 1'b1;
      end
    end
  end

  // Record lookup for the resolved transfer
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the record index and lap of the meta are defined
  meta_fields_t   update_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  pred_record_t   update_record;
  logic           update_record_ok;
  logic [XLEN-1:0] update_end;

  assign update_meta = meta_fields_t'(int_bpu_update.meta);
  assign update_record = record_q[update_meta.index];
  assign update_record_ok = record_valid_q[update_meta.index]
                            && update_record.lap == update_meta.lap;
  assign update_end = int_bpu_update.pc_next - 1'b1;

  // History repair in the cycle of the update, together with the fetch redirect
  assign repair_valid = int_bpu_update.valid && int_bpu_update.mispredict && update_record_ok;
  assign repair_ghist = {update_record.ghist[HIST_W-1:0],
                         block_history(int_bpu_update.taken, update_end[3:2])};
  assign resolve_ras_valid = int_bpu_update.valid && update_record_ok;
  assign resolve_ras_alloc = update_record.ras.alloc;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the record index and lap of the meta are defined
  meta_fields_t decode_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  assign decode_fields = meta_fields_t'(decode_meta);
  assign decode_record_ok = record_valid_q[decode_fields.index]
                            && record_q[decode_fields.index].lap == decode_fields.lap;
  assign decode_ras = record_q[decode_fields.index].ras;

  // Training stage registers
  logic            train_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Training needs only some fields of the update and of the record
  bpu_update_t     train_update_q;
  pred_record_t    train_record_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [XLEN-1:0] train_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_valid_q <= 1'b0;
    end else begin
      train_valid_q <= int_bpu_update.valid && update_record_ok && !runahead_active
                       && int_bpu_update.kind != CT_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (int_bpu_update.valid) begin
      train_update_q <= int_bpu_update;
      train_record_q <= update_record;
      train_end_q <= update_end;
    end
  end

  // Training: which way, and what changes
  bpu_hash_t                  train_hash;
  logic [HIST_W-1:0]          train_history;
  logic [FETCH_OFFSET_W-1:0]  train_last;
  logic                       train_block_ok;
  logic                       train_found;
  logic [WAY_W-1:0]           train_way;
  /* verilator lint_off UNUSEDSIGNAL */
  // Way match and offset were used to find the way
  way_record_t                train_way_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       train_predicted_here;
  logic                       train_target_ok;
  logic                       train_new_indirect;
  logic                       train_is_branch;
  logic                       train_is_return;
  logic                       train_provider_taken;
  logic [PROVIDER_W-1:0]      train_provider;
  logic [1:0]                 provider_table;
  logic [WAY_W-1:0]           btb_victim;
  logic [WAY_W-1:0]           btb_round_robin_q;
  logic [TAGE_TABLES-1:0]     useful_bit;
  logic [TAGE_TABLES-1:0]     alloc_candidate;
  logic                       alloc_found;
  logic [1:0]                 alloc_table;
  logic                       alloc_needed;
  logic                       useful_set;
  logic                       useful_value;
  logic                       useful_clear_longer;
  bpu_write_t                 train_write;
  logic                       train_write_any;
  logic                       tage_trained;
  logic [TAGE_CTR_W-1:0]      provider_ctr_new;
  logic [BIMODAL_CTR_W-1:0]   bimodal_ctr_new;

  logic [TAGE_TABLES-1:0][BTB_WAYS-1:0][TAGE_SETS-1:0] useful_q;
  logic [USEFUL_RESET_W-1:0]  useful_age_q;

  assign train_history = train_record_q.drop ? train_record_q.ghist[GHIST_W-1:BLOCK_HIST_W]
                                             : train_record_q.ghist[HIST_W-1:0];
  assign train_hash = bpu_hash(train_end_q, train_update_q.native, train_history);
  assign train_last = train_end_q[FETCH_OFFSET_W-1:0];
  assign train_block_ok = train_record_q.block_check
                          == block_address(train_end_q, train_update_q.native)[REC_CHECK_W-1:0];
  assign train_is_branch = train_update_q.kind == CT_BRANCH;
  assign train_is_return = train_update_q.kind == CT_RETURN
                           || train_update_q.kind == CT_EXIT_RETURN;

  always_comb begin
    train_found = 1'b0;
    train_way = '0;
    for (int way = BTB_WAYS - 1; way >= 0; way--) begin
      if (train_record_q.way[way].match && train_record_q.way[way].last == train_last) begin
        train_found = 1'b1;
        train_way = WAY_W'(way);
      end
    end
  end

  // Recent allocations: the record of a later block may predate their
  // writes, so we neither allocate the same transfer twice nor reuse the way
  typedef struct packed {
    logic                       valid;
    logic [BTB_INDEX_W-1:0]     index;
    logic [BTB_TAG_W-1:0]       tag;
    logic [FETCH_OFFSET_W-1:0]  last;
    logic [WAY_W-1:0]           way;
  } recent_alloc_t;

  recent_alloc_t [1:0]        recent_q;
  logic                       alloc_duplicate;
  logic [BTB_WAYS-1:0]        way_recent;
  logic [BTB_WAYS-1:0]        way_free;
  logic [BTB_WAYS-1:0]        way_open;
  logic                       alloc_blocked;

  always_comb begin
    alloc_duplicate = 1'b0;
    way_recent = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (recent_q[slot].valid && recent_q[slot].index == train_hash.btb_index) begin
        way_recent[recent_q[slot].way] = 1'b1;
        if (recent_q[slot].tag == train_hash.btb_tag && recent_q[slot].last == train_last) begin
          alloc_duplicate = 1'b1;
        end
      end
    end
    for (int way = 0; way < BTB_WAYS; way++) begin
      way_free[way] = !train_record_q.way[way].valid && !way_recent[way];
      way_open[way] = !way_recent[way]
                      && !(train_record_q.way[way].match && train_record_q.way[way].kind != CT_BRANCH);
    end
  end

  // Victim: a free way, else a way that holds a conditional branch or another
  // block's transfer, else the round-robin way. Jumps, calls and returns of the
  // block are always taken, so losing one costs a redirect every time, while a
  // branch missing from the BTB is just predicted not taken. A new branch
  // therefore never evicts them, and is not entered when they fill the set.
  always_comb begin
    btb_victim = btb_round_robin_q;
    if (way_recent[btb_round_robin_q]) begin
      btb_victim = btb_round_robin_q + 1'b1;
      if (way_recent[btb_victim]) begin
        btb_victim = btb_victim + 1'b1;
      end
    end
    if (!way_open[btb_victim]) begin
      for (int way = BTB_WAYS - 1; way >= 0; way--) begin
        if (way_open[way]) begin
          btb_victim = WAY_W'(way);
        end
      end
    end
    for (int way = BTB_WAYS - 1; way >= 0; way--) begin
      if (way_free[way]) begin
        btb_victim = WAY_W'(way);
      end
    end
  end

  assign alloc_blocked = train_is_branch && !(|way_free) && !(|way_open);

  assign train_way_record = train_record_q.way[train_way];
  assign train_predicted_here = train_record_q.taken && train_record_q.taken_way == train_way;
  assign train_target_ok = train_predicted_here
                           && train_record_q.taken_target == target_pack(train_update_q.target);
  assign train_new_indirect = train_way_record.indirect || train_update_q.kind == CT_JALR
                              || (train_update_q.kind == CT_CALL && train_predicted_here
                                  && !train_target_ok)
                              || (train_update_q.kind == CT_EXIT && train_predicted_here
                                  && !train_target_ok);
  assign train_provider = train_way_record.provider;
  assign provider_table = 2'(train_provider - 1'b1);
  assign train_provider_taken = (train_provider != '0) ? train_way_record.provider_ctr[TAGE_CTR_W-1]
                                                       : train_way_record.bimodal_ctr[BIMODAL_CTR_W-1];
  assign provider_ctr_new = ctr3_update(train_way_record.provider_ctr, train_update_q.taken);
  assign bimodal_ctr_new = ctr2_update(train_way_record.bimodal_ctr, train_update_q.taken);

  // Allocation candidates: longer tables whose entry is not useful
  always_comb begin
    for (int table_index = 0; table_index < TAGE_TABLES; table_index++) begin
      useful_bit[table_index] = useful_q[table_index][train_way][train_hash.tage_index[table_index]];
      alloc_candidate[table_index] = (PROVIDER_W'(table_index) >= train_provider)
                                     && !useful_bit[table_index];
    end
    alloc_found = 1'b0;
    alloc_table = '0;
    for (int table_index = TAGE_TABLES - 1; table_index >= 0; table_index--) begin
      if (alloc_candidate[table_index]) begin
        alloc_found = 1'b1;
        alloc_table = 2'(table_index);
      end
    end
  end

  assign tage_trained = train_valid_q && train_block_ok && train_found && train_is_branch;
  assign alloc_needed = tage_trained && train_provider_taken != train_update_q.taken
                        && train_provider != PROVIDER_W'(TAGE_TABLES);
  assign useful_set = tage_trained && train_provider != '0
                      && train_provider_taken != train_way_record.alt_taken;
  assign useful_value = train_provider_taken == train_update_q.taken;
  assign useful_clear_longer = alloc_needed && !alloc_found;

  // Array writes
  always_comb begin
    train_write = '0;

    if (train_valid_q && train_block_ok && !train_found && train_update_q.taken
        && !alloc_duplicate && !alloc_blocked) begin
      train_write.btb_valid = 1'b1;
      train_write.btb_way = btb_victim;
      train_write.btb_index = train_hash.btb_index;
      train_write.btb_entry = '{
          valid: 1'b1,
          tag: train_hash.btb_tag,
          last: train_last,
          kind: train_update_q.kind,
          indirect: train_update_q.kind == CT_JALR,
          target: target_pack(train_update_q.target)
      };
      if (train_is_branch) begin
        train_write.bimodal_valid = 1'b1;
        train_write.bimodal_bank = btb_victim;
        train_write.bimodal_index = train_hash.bimodal_index;
        train_write.bimodal_ctr = 2'b10;
      end
      if (train_update_q.kind == CT_JALR) begin
        train_write.ind_valid = 1'b1;
        train_write.ind_index = train_hash.ind_index;
        train_write.ind_entry = '{
            valid: 1'b1,
            tag: train_hash.ind_tag,
            target: target_pack(train_update_q.target)
        };
      end
    end

    if (train_valid_q && train_block_ok && train_found) begin
      if (train_way_record.kind != train_update_q.kind
          || train_new_indirect != train_way_record.indirect
          || (train_update_q.taken && !train_is_return && !train_new_indirect
              && !train_target_ok)) begin
        train_write.btb_valid = 1'b1;
        train_write.btb_way = train_way;
        train_write.btb_index = train_hash.btb_index;
        train_write.btb_entry = '{
            valid: 1'b1,
            tag: train_hash.btb_tag,
            last: train_last,
            kind: train_update_q.kind,
            indirect: train_new_indirect,
            target: target_pack(train_update_q.target)
        };
      end
      if (train_new_indirect && train_update_q.taken && !train_is_return && !train_target_ok) begin
        train_write.ind_valid = 1'b1;
        train_write.ind_index = train_hash.ind_index;
        train_write.ind_entry = '{
            valid: 1'b1,
            tag: train_hash.ind_tag,
            target: target_pack(train_update_q.target)
        };
      end
    end

    if (tage_trained) begin
      if (train_provider == '0) begin
        if (bimodal_ctr_new != train_way_record.bimodal_ctr) begin
          train_write.bimodal_valid = 1'b1;
          train_write.bimodal_bank = train_way;
          train_write.bimodal_index = train_hash.bimodal_index;
          train_write.bimodal_ctr = bimodal_ctr_new;
        end
      end else if (provider_ctr_new != train_way_record.provider_ctr) begin
        train_write.tage_valid[0] = 1'b1;
        train_write.tage_table[0] = provider_table;
        train_write.tage_bank[0] = train_way;
        train_write.tage_index[0] = train_hash.tage_index[provider_table];
        train_write.tage_entry[0] = '{
            valid: 1'b1,
            tag: train_hash.tage_tag[provider_table],
            ctr: provider_ctr_new
        };
      end
      if (alloc_needed && alloc_found) begin
        train_write.tage_valid[1] = 1'b1;
        train_write.tage_table[1] = alloc_table;
        train_write.tage_bank[1] = train_way;
        train_write.tage_index[1] = train_hash.tage_index[alloc_table];
        train_write.tage_entry[1] = '{
            valid: 1'b1,
            tag: train_hash.tage_tag[alloc_table],
            ctr: train_update_q.taken ? 3'b100 : 3'b011
        };
      end
    end
  end

  // Fetch predicted this branch taken only if the block's taken way is its own
  assign branch_valid = train_valid_q && train_update_q.native && train_is_branch;
  assign branch_address = train_update_q.pc;
  assign branch_predicted_taken = train_block_ok && train_found && train_predicted_here;

  assign train_write_any = train_write.btb_valid || train_write.bimodal_valid
                           || (|train_write.tage_valid) || train_write.ind_valid;

  // Usefulness bits, cleared together now and then so old entries can be replaced
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      useful_q <= '0;
      useful_age_q <= '0;
      btb_round_robin_q <= '0;
      recent_q <= '0;
    end else begin
      if (train_write.btb_valid && !train_found) begin
        btb_round_robin_q <= btb_round_robin_q + 1'b1;
        recent_q[1] <= recent_q[0];
        recent_q[0] <= '{
            valid: 1'b1,
            index: train_hash.btb_index,
            tag: train_hash.btb_tag,
            last: train_last,
            way: btb_victim
        };
      end
      if (tage_trained) begin
        useful_age_q <= useful_age_q + 1'b1;
      end
      if (tage_trained && useful_age_q == '1) begin
        useful_q <= '0;
      end else begin
        if (useful_set) begin
          useful_q[provider_table][train_way][train_hash.tage_index[provider_table]]
              <= useful_value;
        end
        for (int table_index = 0; table_index < TAGE_TABLES; table_index++) begin
          if (useful_clear_longer && PROVIDER_W'(table_index) >= train_provider) begin
            useful_q[table_index][train_way][train_hash.tage_index[table_index]] <= 1'b0;
          end
        end
      end
    end
  end

  // Write queue
  bpu_write_t [WRITE_QUEUE_DEPTH-1:0]  queue_q;
  logic [WRITE_QUEUE_PTR_W-1:0]        queue_head_q;
  logic [WRITE_QUEUE_PTR_W-1:0]        queue_tail_q;
  logic [WRITE_QUEUE_PTR_W:0]          queue_count_q;
  logic                                queue_push;

  assign queue_push = train_write_any && queue_count_q != (WRITE_QUEUE_PTR_W + 1)'(WRITE_QUEUE_DEPTH);
  assign write_valid = queue_count_q != '0;
  assign write_queue_count = queue_count_q;
  assign write_queue_full = queue_count_q == (WRITE_QUEUE_PTR_W + 1)'(WRITE_QUEUE_DEPTH);
  assign write_request = queue_q[queue_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (write_done) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (WRITE_QUEUE_PTR_W + 1)'(queue_push)
                       - (WRITE_QUEUE_PTR_W + 1)'(write_done);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_q[queue_tail_q] <= train_write;
    end
  end

endmodule
