// HT from the jets and missing ET from the replayed subtracted rows of each event.
module cct_sums
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    localparam int unsigned NumEta = Cfg.num_eta,
    parameter type in_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      logic [RowIndexWidth-1:0] index;
      cct_tower_t [NumEta-1:0] tower;
      cct_tower_t [NumEta-1:0] raw;
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // unsubtracted towers and saturation bits are not needed
    input in_row_t in_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only the event number of the replay tag is used
    input cct_tag_t in_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                         jets_valid_i,
    input cct_jet_entry_t [NumJets-1:0] jets_i,
    input cct_tag_t                     jets_tag_i,

    output logic      sums_valid_o,
    output cct_sums_t sums_o,
    output cct_tag_t  sums_tag_o
);

  // SIZES
  localparam int unsigned HaloRows = (ReplayRows - NumPhi) / 2;
  localparam int unsigned LastMain = HaloRows + NumPhi - 1;
  localparam int unsigned TreeFanIn = 4;  // two adder levels per stage
  localparam int unsigned TreeStages = ($clog2(NumEta) + 1) / 2;
  localparam int unsigned RowSumWidth = EtWidth + $clog2(NumEta);
  localparam int unsigned TrigWidth = TrigFracBits + 2;
  localparam int unsigned LowBits = 10;  // split of the row sum for the table products
  localparam int unsigned ProductWidth = RowSumWidth + TrigWidth;
  localparam int unsigned AccWidth = $clog2(NumPhi * NumEta * EtMax) + TrigFracBits + 1;
  localparam int unsigned NumSlots = 1 << SlotIndexWidth;
  localparam int unsigned JetGroups = (NumJets + TreeFanIn - 1) / TreeFanIn;
  localparam int unsigned HtSumWidth = JetSumWidth + $clog2(NumJets);
  localparam int unsigned GroupWidth = JetSumWidth + $clog2(TreeFanIn);

  typedef logic [RowSumWidth-1:0] row_sum_t;
  typedef logic signed [TrigWidth-1:0] trig_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic [SlotIndexWidth-1:0] slot_t;

  function automatic int unsigned tree_nodes(int unsigned stage);
    int unsigned nodes;
    nodes = NumEta;
    for (int unsigned s = 0; s <= stage; s++) begin
      nodes = (nodes + TreeFanIn - 1) / TreeFanIn;
    end
    return nodes;
  endfunction

  // ROW INPUT
  // Only the 72 rows of the main pass enter the sums. The halo rows before and after are repeats.
  logic     main_valid_q;
  logic     main_first_q;
  logic     main_last_q;
  phi_t     main_phi_q;
  row_sum_t main_tower_q [NumEta];
  seq_t     event_seq_q;
  logic     in_main;

  assign in_main = in_valid_i && 32'(in_row_i.index) >= HaloRows && 32'(in_row_i.index) <= LastMain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
    end else begin
      main_valid_q <= in_main;
    end
  end

  always_ff @(posedge clk_i) begin
    main_first_q <= 32'(in_row_i.index) == HaloRows;
    main_last_q  <= 32'(in_row_i.index) == LastMain;
    main_phi_q   <= in_row_i.phi;
    for (int e = 0; e < NumEta; e++) begin
      main_tower_q[e] <= row_sum_t'(in_row_i.tower[e].et);
    end
    if (in_valid_i && in_row_i.first) begin
      event_seq_q <= in_tag_i.seq;
    end
  end

  // ROW SUM TREE
  logic     [TreeStages:0] tree_valid;
  logic     [TreeStages:0] tree_first;
  logic     [TreeStages:0] tree_last;
  phi_t                    tree_phi   [TreeStages+1];
  row_sum_t                tree_level [TreeStages+1] [NumEta];

  assign tree_valid[0] = main_valid_q;
  assign tree_first[0] = main_first_q;
  assign tree_last[0]  = main_last_q;
  assign tree_phi[0]   = main_phi_q;
  assign tree_level[0] = main_tower_q;

  for (genvar s = 0; s < TreeStages; s++) begin : g_tree
    localparam int unsigned Nodes = tree_nodes(s);
    localparam int unsigned Inputs = (s == 0) ? NumEta : tree_nodes(s - 1);

    logic     valid_q;
    logic     first_q;
    logic     last_q;
    phi_t     phi_q;
    row_sum_t node_q  [Nodes];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= tree_valid[s];
      end
    end

    always_ff @(posedge clk_i) begin
      first_q <= tree_first[s];
      last_q  <= tree_last[s];
      phi_q   <= tree_phi[s];
      for (int n = 0; n < int'(Nodes); n++) begin
        row_sum_t sum;
        sum = '0;
        for (int k = 0; k < int'(TreeFanIn); k++) begin
          if (n * TreeFanIn + k < Inputs) begin
            sum += tree_level[s][n*TreeFanIn+k];
          end
        end
        node_q[n] <= sum;
      end
    end

    assign tree_valid[s+1] = valid_q;
    assign tree_first[s+1] = first_q;
    assign tree_last[s+1]  = last_q;
    assign tree_phi[s+1]   = phi_q;
    always_comb begin
      tree_level[s+1] = '{default: '0};
      for (int n = 0; n < int'(Nodes); n++) begin
        tree_level[s+1][n] = node_q[n];
      end
    end
  end

  // TABLE PRODUCTS
  // The row sum times a table entry is split into two narrow products in one stage and
  // their sum in the next, because the full product does not fit one cycle.
  typedef logic signed [LowBits+TrigWidth-1:0] low_product_t;
  typedef logic signed [RowSumWidth-LowBits+TrigWidth-1:0] high_product_t;
  typedef logic signed [ProductWidth:0] product_t;

  row_sum_t      row_sum;
  trig_t         table_cos;
  trig_t         table_sin;
  logic          part_valid_q;
  logic          part_first_q;
  logic          part_last_q;
  low_product_t  part_cos_low_q;
  high_product_t part_cos_high_q;
  low_product_t  part_sin_low_q;
  high_product_t part_sin_high_q;

  assign row_sum = tree_level[TreeStages][0];

  cct_sums_trig u_trig (
      .phi_i(tree_phi[TreeStages]),
      .cos_o(table_cos),
      .sin_o(table_sin)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= tree_valid[TreeStages];
    end
  end

  always_ff @(posedge clk_i) begin
    low_product_t  low;
    high_product_t high;
    low  = low_product_t'(row_sum[LowBits-1:0]);
    high = high_product_t'(row_sum[RowSumWidth-1:LowBits]);
    part_first_q    <= tree_first[TreeStages];
    part_last_q     <= tree_last[TreeStages];
    part_cos_low_q  <= low * low_product_t'(table_cos);
    part_cos_high_q <= high * high_product_t'(table_cos);
    part_sin_low_q  <= low * low_product_t'(table_sin);
    part_sin_high_q <= high * high_product_t'(table_sin);
  end

  logic     product_valid_q;
  logic     product_first_q;
  logic     product_last_q;
  product_t product_cos_q;
  product_t product_sin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= part_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    product_first_q <= part_first_q;
    product_last_q  <= part_last_q;
    product_cos_q   <= (product_t'(part_cos_high_q) <<< LowBits) + product_t'(part_cos_low_q);
    product_sin_q   <= (product_t'(part_sin_high_q) <<< LowBits) + product_t'(part_sin_low_q);
  end

  // ACCUMULATION
  // X and Y are the negated sums, so each product is subtracted.
  acc_t acc_x_q;
  acc_t acc_y_q;
  logic vector_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_valid_q <= 1'b0;
    end else begin
      vector_valid_q <= product_valid_q && product_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      acc_x_q <= (product_first_q ? '0 : acc_x_q) - AccWidth'(product_cos_q);
      acc_y_q <= (product_first_q ? '0 : acc_y_q) - AccWidth'(product_sin_q);
    end
  end

  // MAGNITUDE AND ANGLE
  logic                     polar_valid;
  logic [     MetWidth-1:0] polar_met;
  logic [MetAngleWidth-1:0] polar_angle;
  seq_t                     polar_seq;

  cct_sums_cordic #(
      .InWidth(AccWidth)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (vector_valid_q),
      .in_x_i     (acc_x_q),
      .in_y_i     (acc_y_q),
      .in_seq_i   (event_seq_q),
      .out_valid_o(polar_valid),
      .out_met_o  (polar_met),
      .out_angle_o(polar_angle),
      .out_seq_o  (polar_seq)
  );

  // MISSING ET BY EVENT NUMBER
  // The jets of an event can arrive after the replay of later events, so each result waits in
  // the slot of its event number modulo 8 until the jets take it.
  typedef struct packed {
    logic [MetAngleWidth-1:0] met_angle;
    logic [MetWidth-1:0]      met;
    seq_t                     seq;
  } met_entry_t;

  logic                      wait_ready;
  logic       [NumSlots-1:0] met_held_q;
  met_entry_t                met_store_q   [NumSlots];
  slot_t                     polar_slot;
  logic                      met_take;
  slot_t                     met_take_slot;

  assign polar_slot = polar_seq[SlotIndexWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      met_held_q <= '0;
    end else begin
      for (int s = 0; s < int'(NumSlots); s++) begin
        if (polar_valid && polar_slot == slot_t'(s) && !wait_ready) begin
          met_held_q[s] <= 1'b1;
        end else if (met_take && met_take_slot == slot_t'(s)) begin
          met_held_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (polar_valid) begin
      met_store_q[polar_slot] <= '{met_angle: polar_angle, met: polar_met, seq: polar_seq};
    end
  end

  // HT
  logic                                    qual_valid_q;
  logic     [NumJets-1:0][JetSumWidth-1:0] qual_et_q;
  cct_tag_t                                qual_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qual_valid_q <= 1'b0;
    end else begin
      qual_valid_q <= jets_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (jets_valid_i) begin
      for (int j = 0; j < int'(NumJets); j++) begin
        logic above;
        above = jets_i[j].obj.valid && jets_i[j].full_et > JetSumWidth'(jets_tag_i.settings.ht_thr);
        qual_et_q[j] <= above ? jets_i[j].full_et : '0;
      end
      qual_tag_q <= jets_tag_i;
    end
  end

  logic                                     group_valid_q;
  logic     [JetGroups-1:0][GroupWidth-1:0] group_sum_q;
  cct_tag_t                                 group_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= qual_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (qual_valid_q) begin
      for (int g = 0; g < int'(JetGroups); g++) begin
        logic [GroupWidth-1:0] sum;
        sum = '0;
        for (int k = 0; k < int'(TreeFanIn); k++) begin
          if (g * TreeFanIn + k < NumJets) begin
            sum += GroupWidth'(qual_et_q[g*TreeFanIn+k]);
          end
        end
        group_sum_q[g] <= sum;
      end
      group_tag_q <= qual_tag_q;
    end
  end

  logic  [HtSumWidth-1:0] ht_total;
  logic  [   HtWidth-1:0] ht;
  slot_t                  ht_slot;

  always_comb begin
    ht_total = '0;
    for (int g = 0; g < int'(JetGroups); g++) begin
      ht_total += HtSumWidth'(group_sum_q[g]);
    end
  end

  assign ht      = |ht_total[HtSumWidth-1:HtWidth] ? '1 : ht_total[HtWidth-1:0];
  assign ht_slot = group_tag_q.seq[SlotIndexWidth-1:0];

  // JOIN
  // HT normally finds its missing ET waiting. If the jets come first, HT stays in the group stage,
  // which holds until the next jets, and waits there for the missing ET of its event.
  logic wait_valid_q;
  logic ht_ready;

  assign ht_ready      = group_valid_q && met_held_q[ht_slot];
  assign wait_ready    = wait_valid_q && polar_valid && polar_slot == ht_slot;
  assign met_take      = ht_ready;
  assign met_take_slot = ht_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= 1'b0;
    end else if (group_valid_q && !ht_ready) begin
      wait_valid_q <= 1'b1;
    end else if (wait_ready) begin
      wait_valid_q <= 1'b0;
    end
  end

  // OUTPUT
  logic      out_valid_q;
  cct_sums_t out_sums_q;
  cct_tag_t  out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= ht_ready || wait_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ht_ready) begin
      out_sums_q <= '{
          met_angle: met_store_q[ht_slot].met_angle,
          met: met_store_q[ht_slot].met,
          ht: ht
      };
      out_tag_q <= group_tag_q;
    end else if (wait_ready) begin
      out_sums_q <= '{met_angle: polar_angle, met: polar_met, ht: ht};
      out_tag_q  <= group_tag_q;
    end
  end

  assign sums_valid_o = out_valid_q;
  assign sums_o       = out_sums_q;
  assign sums_tag_o   = out_tag_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (cfg_ok(
        Cfg
    ) && TreeStages >= 1 && tree_nodes(
        TreeStages - 1
    ) == 1 && RowSumWidth > LowBits && AccWidth <= 48)
    else $fatal(1, "configuration out of range");

  seq_t replay_seq_q;
  logic replay_seen_q;
  seq_t jets_seq_q;
  logic jets_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_seen_q <= 1'b0;
      jets_seen_q   <= 1'b0;
    end else begin
      if (in_valid_i && in_row_i.first) begin
        replay_seen_q <= 1'b1;
        replay_seq_q  <= in_tag_i.seq;
      end
      if (jets_valid_i) begin
        jets_seen_q <= 1'b1;
        jets_seq_q  <= jets_tag_i.seq;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_row_i.first && replay_seen_q |-> in_tag_i.seq == replay_seq_q + 1'b1)
  else $error("replay of event %0d out of order", in_tag_i.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_valid_i && jets_seen_q |-> jets_tag_i.seq == jets_seq_q + 1'b1)
  else $error("jets of event %0d out of order", jets_tag_i.seq);

  // Replay runs of 88 rows
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> in_row_i.first == (in_row_i.index == '0) &&
      in_row_i.last == (32'(in_row_i.index) == ReplayRows - 1))
  else $error("replay markers on the wrong row");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_row_i.last |=> in_valid_i && in_row_i.index == $past(
      in_row_i.index
  ) + 1'b1)
  else $error("replay rows not consecutive");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_row_i.first |-> $past(
      in_valid_i
  ))
  else $error("replay started without its first row");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_main |-> 32'(in_row_i.phi) == 32'(in_row_i.index) - HaloRows)
  else $error("main replay row with the wrong phi");

  // The missing ET must reach the CORDIC before the next replay takes the tag register.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_row_i.first |-> !part_valid_q && !product_valid_q && !vector_valid_q)
  else $error("next replay started before the previous sums left the accumulator");

  // Jets of the events five to eight back must have come by the time a result is stored, because
  // they are due before T0+L-24 of their own event.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      polar_valid |-> !met_held_q[polar_slot] && !met_held_q[polar_slot+slot_t'(1)] &&
      !met_held_q[polar_slot+slot_t'(2)] && !met_held_q[polar_slot+slot_t'(3)])
  else $error("jets missing for an event before %0d", polar_seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ht_ready |-> met_store_q[ht_slot].seq == group_tag_q.seq)
  else
    $error(
        "missing ET of event %0d found in place of %0d", met_store_q[ht_slot].seq, group_tag_q.seq
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ht_ready && wait_ready))
  else $error("two events completed in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_ready |-> polar_seq == group_tag_q.seq)
  else $error("missing ET of event %0d found in place of %0d", polar_seq, group_tag_q.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_valid_q |-> !group_valid_q)
  else $error("jets of event %0d arrived while earlier jets waited", group_tag_q.seq);

  // Main rows in one run
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      product_valid_q && !product_first_q |-> $past(
      product_valid_q
  ) && !$past(
      product_last_q
  ))
  else $error("accumulated row outside the run of an event");

  // Event order
  localparam int unsigned OrderDepth = 4;

  cct_tag_t [OrderDepth-1:0] order_tag_q;
  logic     [           2:0] order_count_q;
  logic     [           1:0] order_head_q;
  logic     [           1:0] order_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_count_q <= '0;
      order_head_q  <= '0;
      order_tail_q  <= '0;
    end else begin
      order_count_q <= order_count_q + 3'(jets_valid_i) - 3'(sums_valid_o);
      if (jets_valid_i) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (sums_valid_o) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (jets_valid_i) begin
      order_tag_q[order_tail_q] <= jets_tag_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sums_valid_o |-> order_count_q != '0 && sums_tag_o == order_tag_q[order_head_q])
  else $error("sums of event %0d out of the order of the jets", sums_tag_o.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_valid_i |-> 32'(order_count_q) < OrderDepth - 1 || sums_valid_o)
  else $error("jets of event %0d with %0d earlier lists unanswered", jets_tag_i.seq, order_count_q);
`endif

endmodule
