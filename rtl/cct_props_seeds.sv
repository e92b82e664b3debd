// Seed records in label order, per-label store and leading seed of every final label.
module cct_props_seeds
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter int unsigned NumLanes = 4,
    parameter type in_row_t = struct packed {
      logic parity;
      logic last;
      phi_t phi;
      struct packed {
        logic                           valid;
        logic                           high;
        label_id_t                      id;
        et_t                            et;
        cct_label_t                     label;
        logic [EtWidth+4:0]             share_sum;
        logic [CentroidWeightWidth+4:0] weight_sum;
        logic [CentroidWeightWidth+6:0] eta_moment;
        logic [CentroidWeightWidth+6:0] phi_moment;
        logic                           share_sat;
        logic [EtWidth+3:0]             core_et;
        logic [IsoWidth-1:0]            iso;
      } [Cfg.num_eta/2-1:0] slot;
    },
    parameter type entry_t = struct packed {
      phi_t                           phi;
      eta_t                           eta;
      cct_label_t                     label;
      logic [EtWidth+4:0]             share_sum;
      logic [CentroidWeightWidth+4:0] weight_sum;
      logic [CentroidWeightWidth+6:0] eta_moment;
      logic [CentroidWeightWidth+6:0] phi_moment;
      logic                           share_sat;
      logic [EtWidth+3:0]             core_et;
      logic [IsoWidth-1:0]            iso;
    },
    parameter type lead_t = struct packed {
      logic      valid;
      label_id_t id;
      et_t       et;
    },
    localparam int unsigned StoreDepth = 2 * MaxSeeds / NumLanes,
    localparam int unsigned StoreAddrWidth = $clog2(StoreDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    in_valid_i,
    input in_row_t in_row_i,

    // Clears the event's table bank
    input logic event_valid_i,
    input logic event_parity_i,

    input  logic                                      read_en_i,
    input  logic   [StoreAddrWidth-1:0]               read_addr_i,
    output entry_t [      NumLanes-1:0]               read_data_o,
    output logic   [               1:0][MaxSeeds-1:0] present_o,
    output lead_t  [               1:0][MaxSeeds-1:0] leads_o,
    output logic                                      done_o,
    output logic                                      done_parity_o
);

  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned NumSlots = NumEta / 2;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned BankWidth = $clog2(NumLanes);
  localparam int unsigned FifoDepth = 32;
  localparam int unsigned FifoAddrWidth = $clog2(FifoDepth);
  localparam in_row_t InProbe = '0;

  typedef type (InProbe.slot[0]) seed_t;

  typedef struct packed {
    logic                 parity;
    phi_t                 phi;
    logic [SlotWidth-1:0] slot;
    seed_t                seed;
  } lane_t;

  // ROW FIFO
  // Rows without seeds are not stored, except row 71, which closes the event.
  logic                        push;
  logic    [FifoAddrWidth-1:0] write_ptr_q;
  logic    [FifoAddrWidth-1:0] read_ptr_q;
  logic    [  FifoAddrWidth:0] count_q;
  logic                        issue;
  logic                        fifo_out_valid_q;
  in_row_t                     fifo_out;
  logic    [     NumSlots-1:0] in_mask;

  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      in_mask[slot] = in_row_i.slot[slot].valid;
    end
  end

  assign push = in_valid_i && (|in_mask || in_row_i.last);

  cct_ram_1r1w #(
      .Depth(FifoDepth),
      .Width($bits(in_row_t))
  ) u_fifo (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push),
      .wr_addr_i(write_ptr_q),
      .wr_data_i(in_row_i),
      .rd_en_i  (issue),
      .rd_addr_i(read_ptr_q),
      .rd_data_o(fifo_out)
  );

  // HEAD ROW
  // The seed count of the head row is kept beside its mask, so that the row's last cycle, and
  // with it the FIFO read, is known from a register instead of from the ranks of its seeds.
  localparam int unsigned CountWidth = $clog2(NumSlots + 1);

  typedef logic [NumLanes-1:0] tally_t;  // bit k: more than k seeds, saturating

  function automatic tally_t add_tallies(tally_t low, tally_t high);
    tally_t sum;
    sum = low | high;
    for (int k = 1; k < NumLanes; k++) begin
      for (int i = 0; i < k; i++) begin
        sum[k] |= low[i] & high[k-1-i];
      end
    end
    return sum;
  endfunction

  function automatic logic [CountWidth-1:0] count_seeds(logic [NumSlots-1:0] mask);
    logic [NumSlots-1:0][CountWidth-1:0] partial;
    for (int slot = 0; slot < NumSlots; slot++) begin
      partial[slot] = CountWidth'(mask[slot]);
    end
    for (int span = 1; span < NumSlots; span *= 2) begin
      for (int slot = 0; slot + span < NumSlots; slot += 2 * span) begin
        partial[slot] += partial[slot+span];
      end
    end
    return partial[0];
  endfunction

  in_row_t                                head_q;
  logic                                   head_valid_q;
  logic    [  NumSlots-1:0]               remaining_q;
  logic    [CountWidth-1:0]               remaining_count_q;
  tally_t  [  NumSlots-1:0]               ahead;
  logic    [  NumSlots-1:0]               taken;
  logic    [  NumLanes-1:0][NumSlots-1:0] lane_pick;
  logic    [  NumSlots-1:0]               remaining_next;
  logic                                   head_finishing;
  logic                                   load;
  logic    [  NumSlots-1:0]               fifo_out_mask;
  logic    [  NumLanes-1:0]               lane_hit;

  // Seeds ahead of each slot
  // A parallel prefix over the slots, because a serial count is too deep at 20 slots.
  always_comb begin
    tally_t [NumSlots-1:0] upto;
    for (int slot = 0; slot < NumSlots; slot++) begin
      upto[slot] = tally_t'(remaining_q[slot]);
    end
    for (int span = 1; span < NumSlots; span *= 2) begin
      for (int slot = NumSlots - 1; slot >= span; slot--) begin
        upto[slot] = add_tallies(upto[slot-span], upto[slot]);
      end
    end
    ahead[0] = '0;
    for (int slot = 1; slot < NumSlots; slot++) begin
      ahead[slot] = upto[slot-1];
    end
  end

  // Up to four leading seeds
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      logic [NumLanes:0] at_least;  // bit k: at least k seeds ahead
      at_least = {ahead[slot], 1'b1};
      taken[slot] = remaining_q[slot] && !ahead[slot][NumLanes-1];
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_pick[lane][slot] = taken[slot] && at_least[lane] && !at_least[lane+1];
      end
      fifo_out_mask[slot] = fifo_out.slot[slot].valid;
    end
    remaining_next = remaining_q & ~taken;
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_hit[lane] = remaining_count_q > CountWidth'(lane);
    end
  end

  assign head_finishing = head_valid_q && remaining_count_q <= CountWidth'(NumLanes);
  assign load = fifo_out_valid_q && (!head_valid_q || head_finishing);
  assign issue = count_q != '0 && (!fifo_out_valid_q || load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q       <= '0;
      read_ptr_q        <= '0;
      count_q           <= '0;
      fifo_out_valid_q  <= 1'b0;
      head_valid_q      <= 1'b0;
      remaining_q       <= '0;
      remaining_count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + (FifoAddrWidth + 1)'(push) - (FifoAddrWidth + 1)'(issue);
      fifo_out_valid_q <= issue || (fifo_out_valid_q && !load);
      if (load) begin
        head_valid_q      <= 1'b1;
        remaining_q       <= fifo_out_mask;
        remaining_count_q <= count_seeds(fifo_out_mask);
      end else if (head_finishing) begin
        head_valid_q      <= 1'b0;
        remaining_q       <= '0;
        remaining_count_q <= '0;
      end else begin
        remaining_q <= remaining_next;
        if (head_valid_q) begin
          remaining_count_q <= remaining_count_q - CountWidth'(NumLanes);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      head_q <= fifo_out;
    end
  end

  // LANES
  // Up to four seeds leave the head row per cycle, in eta order and so in own-label order.
  logic  [NumLanes-1:0] lane_valid1_q;
  lane_t [NumLanes-1:0] lane1_q;
  logic                 done1_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_t selected;
      selected = '0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        selected.slot |= lane_pick[lane][slot] ? SlotWidth'(slot) : '0;
        selected.seed |= lane_pick[lane][slot] ? head_q.slot[slot] : '0;
      end
      selected.parity = head_q.parity;
      selected.phi = head_q.phi;
      lane1_q[lane] <= selected;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid1_q <= '0;
      done1_q       <= 1'b0;
    end else begin
      lane_valid1_q <= head_valid_q ? lane_hit : '0;
      done1_q <= head_finishing && head_q.last;
    end
  end

  // STORE
  // Bank by the low bits of the own label. The lanes of one cycle carry consecutive labels.
  logic   [NumLanes-1:0]                     store_write;
  logic   [NumLanes-1:0][StoreAddrWidth-1:0] store_addr;
  entry_t [NumLanes-1:0]                     store_data;

  always_comb begin
    entry_t [NumLanes-1:0] lane_entry;
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_entry[lane].phi = lane1_q[lane].phi;
      lane_entry[lane].eta = eta_t'(2 * lane1_q[lane].slot) + eta_t'(lane1_q[lane].seed.high);
      lane_entry[lane].label = lane1_q[lane].seed.label;
      lane_entry[lane].share_sum = lane1_q[lane].seed.share_sum;
      lane_entry[lane].weight_sum = lane1_q[lane].seed.weight_sum;
      lane_entry[lane].eta_moment = lane1_q[lane].seed.eta_moment;
      lane_entry[lane].phi_moment = lane1_q[lane].seed.phi_moment;
      lane_entry[lane].share_sat = lane1_q[lane].seed.share_sat;
      lane_entry[lane].core_et = lane1_q[lane].seed.core_et;
      lane_entry[lane].iso = lane1_q[lane].seed.iso;
    end
    store_write = '0;
    store_addr  = '0;
    store_data  = '0;
    for (int bank = 0; bank < NumLanes; bank++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        logic pick;
        pick = lane_valid1_q[lane] && lane1_q[lane].seed.id[BankWidth-1:0] == BankWidth'(bank);
        store_write[bank] |= pick;
        store_addr[bank] |= pick ?
            {lane1_q[lane].parity, lane1_q[lane].seed.id[LabelWidth-1:BankWidth]} : '0;
        store_data[bank] |= pick ? lane_entry[lane] : '0;
      end
    end
  end

  for (genvar bank = 0; bank < NumLanes; bank++) begin : g_store
    cct_ram_1r1w #(
        .Depth(StoreDepth),
        .Width($bits(entry_t))
    ) u_store (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (store_write[bank]),
        .wr_addr_i(store_addr[bank]),
        .wr_data_i(store_data[bank]),
        .rd_en_i  (read_en_i),
        .rd_addr_i(read_addr_i),
        .rd_data_o(read_data_o[bank])
    );
  end

  // PRESENT SEEDS
  logic [1:0][MaxSeeds-1:0] present_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_present_bank
    for (genvar label = 0; label < MaxSeeds; label++) begin : g_present
      logic set;

      always_comb begin
        set = 1'b0;
        for (int lane = 0; lane < NumLanes; lane++) begin
          set |= lane_valid1_q[lane] && lane1_q[lane].parity == bank[0] &&
              lane1_q[lane].seed.id == label_id_t'(label);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          present_q[bank][label] <= 1'b0;
        end else if (event_valid_i && event_parity_i == bank[0]) begin
          present_q[bank][label] <= 1'b0;
        end else if (set) begin
          present_q[bank][label] <= 1'b1;
        end
      end
    end
  end

  assign present_o = present_q;

  // LEADING SEEDS
  // Highest ET, lower label wins
  function automatic logic beats(lead_t a, lead_t b);
    return a.valid && (!b.valid || a.et > b.et || (a.et == b.et && a.id < b.id));
  endfunction

  logic      [NumLanes-1:0] best2_q;
  lead_t     [NumLanes-1:0] candidate2_q;
  label_id_t [NumLanes-1:0] label2_q;
  logic                     parity2_q;
  logic                     done2_q;

  always_ff @(posedge clk_i) begin
    lead_t [NumLanes-1:0] candidate;
    logic  [NumLanes-1:0] eligible;
    for (int lane = 0; lane < NumLanes; lane++) begin
      eligible[lane] = lane_valid1_q[lane] && lane1_q[lane].seed.label.valid;
      candidate[lane].valid = eligible[lane];
      candidate[lane].id = lane1_q[lane].seed.id;
      candidate[lane].et = lane1_q[lane].seed.et;
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic beaten;
      beaten = 1'b0;
      for (int other = 0; other < NumLanes; other++) begin
        if (other != lane && eligible[other] &&
            lane1_q[other].seed.label.id == lane1_q[lane].seed.label.id &&
            beats(
                candidate[other], candidate[lane]
            )) begin
          beaten = 1'b1;
        end
      end
      best2_q[lane]      <= eligible[lane] && !beaten;
      candidate2_q[lane] <= candidate[lane];
      label2_q[lane]     <= lane1_q[lane].seed.label.id;
    end
    parity2_q <= lane1_q[0].parity;
  end

  logic      [1:0][MaxSeeds-1:0] lead_valid_q;
  label_id_t [1:0][MaxSeeds-1:0] lead_id_q;
  et_t       [1:0][MaxSeeds-1:0] lead_et_q;
  lead_t     [1:0][MaxSeeds-1:0] leads;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int label = 0; label < MaxSeeds; label++) begin
        leads[bank][label].valid = lead_valid_q[bank][label];
        leads[bank][label].id    = lead_id_q[bank][label];
        leads[bank][label].et    = lead_et_q[bank][label];
      end
    end
  end

  for (genvar label = 0; label < MaxSeeds; label++) begin : g_lead
    lead_t incoming;
    logic  write;

    always_comb begin
      incoming = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        incoming |= (best2_q[lane] && label2_q[lane] == label_id_t'(label)) ?
            candidate2_q[lane] : '0;
      end
      write = beats(incoming, parity2_q ? leads[1][label] : leads[0][label]);
    end

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          lead_valid_q[bank][label] <= 1'b0;
        end else if (event_valid_i && event_parity_i == bank[0]) begin
          lead_valid_q[bank][label] <= 1'b0;
        end else if (write && parity2_q == bank[0]) begin
          lead_valid_q[bank][label] <= 1'b1;
        end
      end

      always_ff @(posedge clk_i) begin
        if (write && parity2_q == bank[0]) begin
          lead_id_q[bank][label] <= incoming.id;
          lead_et_q[bank][label] <= incoming.et;
        end
      end
    end
  end

  assign leads_o = leads;

  // DONE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done2_q       <= 1'b0;
      done_o        <= 1'b0;
      done_parity_o <= 1'b0;
    end else begin
      done2_q       <= done1_q;
      done_o        <= done2_q;
      done_parity_o <= parity2_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < (FifoAddrWidth + 1)'(FifoDepth))
  else $error("seed row FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(remaining_count_q) == $countones(
      remaining_q
  ))
  else $error("head row seed count differs from its mask");
  logic [NumLanes-1:0][NumLanes-1:0] bank_hit;

  always_comb begin
    for (int bank = 0; bank < NumLanes; bank++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        bank_hit[bank][lane] = lane_valid1_q[lane] &&
            lane1_q[lane].seed.id[BankWidth-1:0] == BankWidth'(bank);
      end
    end
  end

  for (genvar bank = 0; bank < NumLanes; bank++) begin : g_bank_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(bank_hit[bank]) <= 1)
    else $error("two seeds of one cycle in one store bank");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(event_valid_i && |lane_valid1_q && event_parity_i == lane1_q[0].parity))
  else $error("seed tables cleared while the event is extracted");
`endif

endmodule
