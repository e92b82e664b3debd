// Jet finder: 9x9 window sums of the unsubtracted replay, local maxima, area subtraction, top 12.
module cct_jet
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter type in_row_t = struct packed {
      logic                         first;
      logic                         last;
      phi_t                         phi;
      logic [RowIndexWidth-1:0]     index;
      cct_tower_t [Cfg.num_eta-1:0] tower;
      cct_tower_t [Cfg.num_eta-1:0] raw;
    },
    localparam int unsigned NumEta = Cfg.num_eta
) (
    input logic clk_i,
    input logic rst_ni,

    // Pile-up replay
    input logic                               in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // subtracted towers, phi and last are not needed here
    input in_row_t                            in_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input cct_tag_t                           in_tag_i,
    input logic                               density_valid_i,
    input logic     [NumEta-1:0][EtWidth-1:0] density_i,

    // Jets of one event
    output logic                               jets_valid_o,
    output cct_jet_entry_t [      NumJets-1:0] jets_o,
    output logic           [JetCountWidth-1:0] jet_count_o,
    output cct_tag_t                           jets_tag_o
);

  // SIZES
  localparam int unsigned RingSumWidth = EtWidth + 4;  // nine rings
  localparam int unsigned AreaWidth = JetSumWidth;
  localparam int unsigned AreaFactor = 2 * JetHalf + 1;  // towers per ring in the window

  typedef logic [NumEta-1:0][AreaWidth-1:0] areas_t;

  // INPUT REGISTER
  logic                                      row_valid_q;
  logic     [RowIndexWidth-1:0]              row_index_q;
  logic     [       NumEta-1:0][EtWidth-1:0] row_et_q;
  logic     [       NumEta-1:0]              row_sat_q;
  cct_tag_t                                  tag_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      row_index_q <= in_row_i.index;
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        row_et_q[eta]  <= in_row_i.raw[eta].sat ? et_t'(EtMax) : in_row_i.raw[eta].et;
        row_sat_q[eta] <= in_row_i.raw[eta].sat;
      end
    end
    if (in_valid_i && in_row_i.first) begin
      tag_in_q <= in_tag_i;
    end
  end

  // AREA TERMS
  // Nine times the density summed over the window's rings, as three sums of three rings.
  function automatic logic [EtWidth-1:0] rho_at(logic [NumEta-1:0][EtWidth-1:0] rho, int eta);
    if (eta >= 0 && eta < int'(NumEta)) begin
      return rho[eta];
    end
    return '0;
  endfunction

  localparam int unsigned ThirdCount = NumEta + 2;  // eta -1 to NumEta

  function automatic logic [RingSumWidth-1:0] third_at(
      logic [ThirdCount-1:0][RingSumWidth-1:0] thirds, int eta);
    if (eta >= -1 && eta <= int'(NumEta)) begin
      return thirds[eta+1];
    end
    return '0;
  endfunction

  logic                                      density_q;
  logic   [ThirdCount-1:0][RingSumWidth-1:0] ring_third_q;
  logic                                      ring_valid_q;
  logic   [    NumEta-1:0][RingSumWidth-1:0] ring_nine_q;
  logic                                      area_valid_q;
  areas_t                                    area_next_q;
  logic                                      area_pending_q;
  areas_t                                    area_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      density_q    <= 1'b0;
      ring_valid_q <= 1'b0;
      area_valid_q <= 1'b0;
    end else begin
      density_q    <= density_valid_i;
      ring_valid_q <= density_q;
      area_valid_q <= ring_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (density_valid_i) begin
      for (int slot = 0; slot < int'(ThirdCount); slot++) begin
        ring_third_q[slot] <= RingSumWidth'(rho_at(density_i, slot - 2)) +
            RingSumWidth'(rho_at(density_i, slot - 1)) + RingSumWidth'(rho_at(density_i, slot));
      end
    end
    if (density_q) begin
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        ring_nine_q[eta] <= third_at(ring_third_q, eta - 3) + third_at(ring_third_q, eta) +
            third_at(ring_third_q, eta + 3);
      end
    end
    if (ring_valid_q) begin
      for (int eta = 0; eta < int'(NumEta); eta++) begin
        area_next_q[eta] <= AreaWidth'(AreaFactor) * AreaWidth'(ring_nine_q[eta]);
      end
    end
  end

  // WINDOW SUMS
  logic                             window_valid;
  logic         [RowIndexWidth-1:0] window_index;
  cct_jet_key_t [       NumEta-1:0] window_key;
  logic         [       NumEta-1:0] window_sat;

  cct_jet_window #(
      .NumEta(NumEta)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (row_valid_q),
      .in_index_i (row_index_q),
      .in_et_i    (row_et_q),
      .in_sat_i   (row_sat_q),
      .out_valid_o(window_valid),
      .out_index_o(window_index),
      .out_key_o  (window_key),
      .out_sat_o  (window_sat)
  );

  // LOCAL MAXIMA
  logic                               peak_start;
  logic                               peak_valid;
  logic                               peak_first;
  logic                               peak_last;
  phi_t                               peak_phi;
  logic [NumEta-1:0][JetSumWidth-1:0] peak_sum;
  logic [NumEta-1:0]                  peak_sat;
  logic [NumEta-1:0]                  peak_bits;

  cct_jet_peak #(
      .NumEta(NumEta)
  ) u_peak (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (window_valid),
      .in_index_i (window_index),
      .in_key_i   (window_key),
      .in_sat_i   (window_sat),
      .start_o    (peak_start),
      .out_valid_o(peak_valid),
      .out_first_o(peak_first),
      .out_last_o (peak_last),
      .out_phi_o  (peak_phi),
      .out_sum_o  (peak_sum),
      .out_sat_o  (peak_sat),
      .out_peak_o (peak_bits)
  );

  // EVENT CONTEXT
  // Taken when the event's first centre row loads, which is long after the previous event's
  // list is complete and before the next event's density or tag can arrive.
  cct_tag_t tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      area_pending_q <= 1'b0;
    end else if (area_valid_q) begin
      area_pending_q <= 1'b1;
    end else if (peak_start) begin
      area_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (peak_start) begin
      area_q <= area_next_q;
      tag_q  <= tag_in_q;
    end
  end

  // SELECTION
  logic                                select_busy;
  logic                                list_valid;
  logic [NumJets-1:0]                  list_valid_bits;
  logic [NumJets-1:0][JetSumWidth-1:0] list_energy;
  phi_t [NumJets-1:0]                  list_phi;
  eta_t [NumJets-1:0]                  list_eta;
  logic [NumJets-1:0]                  list_sat;

  cct_jet_select #(
      .NumEta(NumEta)
  ) u_select (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (peak_valid),
      .in_first_i       (peak_first),
      .in_last_i        (peak_last),
      .in_phi_i         (peak_phi),
      .in_sum_i         (peak_sum),
      .in_sat_i         (peak_sat),
      .in_peak_i        (peak_bits),
      .area_i           (area_q),
      .threshold_i      (tag_q.settings.jet_thr),
      .busy_o           (select_busy),
      .list_valid_o     (list_valid),
      .list_valid_bits_o(list_valid_bits),
      .list_energy_o    (list_energy),
      .list_phi_o       (list_phi),
      .list_eta_o       (list_eta),
      .list_sat_o       (list_sat)
  );

  // OUTPUT
  logic                               jets_valid_q;
  cct_jet_entry_t [      NumJets-1:0] jets_q;
  logic           [JetCountWidth-1:0] jet_count_q;
  cct_tag_t                           jets_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jets_valid_q <= 1'b0;
    end else begin
      jets_valid_q <= list_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_valid) begin
      jets_tag_q  <= tag_q;
      jet_count_q <= JetCountWidth'($countones(list_valid_bits));
      for (int jet = 0; jet < int'(NumJets); jet++) begin
        cct_jet_entry_t entry;
        logic           over;
        over  = list_energy[jet] > JetSumWidth'((1 << ObjEtWidth) - 1);
        entry = '0;
        if (list_valid_bits[jet]) begin
          entry.full_et   = list_energy[jet];
          entry.obj.valid = 1'b1;
          entry.obj.sat   = list_sat[jet] || over;
          entry.obj.phi   = list_phi[jet];
          entry.obj.eta   = list_eta[jet];
          entry.obj.et    = over ? '1 : list_energy[jet][ObjEtWidth-1:0];
        end
        jets_q[jet] <= entry;
      end
    end
  end

  assign jets_valid_o = jets_valid_q;
  assign jets_o       = jets_q;
  assign jet_count_o  = jet_count_q;
  assign jets_tag_o   = jets_tag_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (cfg_ok(Cfg))
    else $fatal(1, "configuration out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) peak_start |-> area_pending_q)
  else $error("no density for the event's first centre row");

  assert property (@(posedge clk_i) disable iff (!rst_ni) area_valid_q |-> !area_pending_q)
  else $error("density of the next event before the previous one was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) peak_start |-> !select_busy)
  else $error("next event's context loaded while the previous list was open");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_row_i.first |-> in_row_i.index == '0)
  else $error("first replay row without index 0");

  // Event order
  localparam int unsigned ListOffset = 15;  // last replay row to the list
  localparam int unsigned OrderAgeWidth = $clog2(ListOffset + 2);
  localparam logic [OrderAgeWidth-1:0] OrderIdle = '1;

  logic     [OrderAgeWidth-1:0] order_age_q;  // cycles since the last replay row, saturating
  cct_tag_t                     order_replay_tag_q;
  cct_tag_t                     order_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_age_q <= OrderIdle;
    end else if (in_valid_i && in_row_i.last) begin
      order_age_q <= OrderAgeWidth'(1);
    end else if (order_age_q != OrderIdle) begin
      order_age_q <= order_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_row_i.first) begin
      order_replay_tag_q <= in_tag_i;
    end
    if (in_valid_i && in_row_i.last) begin
      order_tag_q <= order_replay_tag_q;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_valid_o == (32'(order_age_q) == ListOffset))
  else $error("jet list not %0d cycles after the event's last replay row", ListOffset);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_valid_o |-> jets_tag_o == order_tag_q)
  else $error("jet list of event %0d carries another event's tag", jets_tag_o.seq);
`endif

endmodule
