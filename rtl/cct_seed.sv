// Seed finder and raster labelling of the subtracted tower stream.
module cct_seed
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
    parameter type out_row_t = struct packed {
      logic                         first;
      logic                         last;
      phi_t                         phi;
      cct_label_t [Cfg.num_eta-1:0] tower;
    },
    parameter type delay_row_t = struct packed {
      logic                             first;
      logic                             last;
      phi_t                             phi;
      cct_tower_t [Cfg.num_eta-1:0]     tower;
      cct_own_label_t [Cfg.num_eta-1:0] own;
    },
    localparam int unsigned NumEta = Cfg.num_eta
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // raw towers and the last flag are not needed here
    input  in_row_t          in_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cct_tag_t         in_tag_i,
    output logic             out_valid_o,
    output out_row_t         out_row_o,
    output cct_tag_t         out_tag_o,
    output logic             delay_valid_o,
    output delay_row_t       delay_row_o,
    output logic             flag_valid_o,
    output cct_flag_report_t flag_o
);

  localparam int unsigned HaloRows = (ReplayRows - NumPhi) / 2;  // replay index of row 0
  localparam int unsigned FirstCentre = HaloRows + 1;  // index arriving when row 0 is centred
  localparam int unsigned LastCentre = HaloRows + NumPhi;
  localparam int unsigned CountWidth = $clog2(NumEta + 1);
  localparam int unsigned BaseWidth = LabelWidth + 1;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BaseWidth-1:0] base_t;

  // WINDOW
  // The replay halo already puts row 71 before row 0 and row 0 after row 71, so a plain
  // three-row window over the stream covers the phi wrap without extra cycles.
  cct_tower_t [NumEta-1:0] row_above;
  cct_tower_t [NumEta-1:0] row_centre;
  phi_t                    centre_phi;
  logic                    above_later;  // centre in row 0, row above is row 71
  logic                    below_earlier;  // centre in row 71, row below is row 0
  cct_tag_t                tag_q;
  logic                    centre_valid;
  logic                    centre_first;
  logic                    centre_last;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      row_above  <= row_centre;
      row_centre <= in_row_i.tower;
      centre_phi <= in_row_i.phi;
    end
    if (in_valid_i && in_row_i.first) begin
      tag_q <= in_tag_i;
    end
  end

  // The seam flags are decoded from the input phi a cycle early, which keeps the phi compare
  // out of the seed compare.
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      above_later   <= in_row_i.phi == '0;
      below_earlier <= in_row_i.phi == phi_t'(NumPhi - 1);
    end
  end

  assign centre_valid = in_valid_i && 32'(in_row_i.index) >= FirstCentre &&
      32'(in_row_i.index) <= LastCentre;
  assign centre_first = 32'(in_row_i.index) == FirstCentre;
  assign centre_last = 32'(in_row_i.index) == LastCentre;

  // MASK AND LOCAL MAXIMUM
  logic [NumEta-1:0] mask;
  logic [NumEta-1:0] seed;

  function automatic et_t et_at(cct_tower_t [NumEta-1:0] row, int eta);
    if (eta < 0 || eta >= int'(NumEta)) begin
      return '0;
    end
    return row[eta].et;
  endfunction

  // A neighbour earlier in raster order must be strictly lower, a later one may be equal
  function automatic logic beats(et_t centre, et_t neighbour, logic later);
    return later ? centre >= neighbour : centre > neighbour;
  endfunction

  always_comb begin
    for (int e = 0; e < NumEta; e++) begin
      et_t  centre;
      logic beats_above;
      logic beats_below;
      logic beats_row;
      centre = row_centre[e].et;
      mask[e] = centre > tag_q.settings.nbr_thr;
      beats_above = beats(centre, et_at(row_above, e - 1), above_later) &&
          beats(centre, et_at(row_above, e), above_later) &&
          beats(centre, et_at(row_above, e + 1), above_later);
      beats_row = centre > et_at(row_centre, e - 1) && centre >= et_at(row_centre, e + 1);
      beats_below = beats(centre, et_at(in_row_i.tower, e - 1), !below_earlier) &&
          beats(centre, et_at(in_row_i.tower, e), !below_earlier) &&
          beats(centre, et_at(in_row_i.tower, e + 1), !below_earlier);
      seed[e] = mask[e] && centre > tag_q.settings.seed_thr && beats_above && beats_row &&
          beats_below;
    end
  end

  // COMPARE STAGE
  logic                    s1_valid;
  logic                    s1_first;
  logic                    s1_last;
  phi_t                    s1_phi;
  logic       [NumEta-1:0] s1_mask;
  logic       [NumEta-1:0] s1_seed;
  cct_tower_t [NumEta-1:0] s1_tower;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid <= 1'b0;
      s1_first <= 1'b0;
      s1_last  <= 1'b0;
    end else begin
      s1_valid <= centre_valid;
      s1_first <= centre_valid && centre_first;
      s1_last  <= centre_valid && centre_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (centre_valid) begin
      s1_phi   <= centre_phi;
      s1_mask  <= mask;
      s1_seed  <= seed;
      s1_tower <= row_centre;
    end
  end

  // LABELS
  // Log-depth prefix count of the seeds before each tower. Each level reads the previous
  // level's value at e - span before overwriting it because e runs downwards.
  count_t [NumEta-1:0] inclusive;
  count_t [NumEta-1:0] offset;
  count_t              row_total;

  always_comb begin
    for (int e = 0; e < NumEta; e++) begin
      inclusive[e] = count_t'(s1_seed[e]);
    end
    for (int span = 1; span < NumEta; span *= 2) begin
      for (int e = NumEta - 1; e >= span; e--) begin
        inclusive[e] = inclusive[e] + inclusive[e-span];
      end
    end
    offset[0] = '0;
    for (int e = 1; e < NumEta; e++) begin
      offset[e] = inclusive[e-1];
    end
    row_total = inclusive[NumEta-1];
  end

  // The count of earlier seeds saturates at MaxSeeds, which is all the labelling needs.
  base_t              base;
  base_t              row_base;
  base_t              next_base;
  base_t [NumEta-1:0] number;
  logic  [NumEta-1:0] labelled;
  logic               row_overflow;
  logic               overflow_seen;
  logic               event_overflow;

  assign row_base = s1_first ? '0 : base;

  always_comb begin
    next_base = row_base + base_t'(row_total);
    if (32'(next_base) > MaxSeeds) begin
      next_base = base_t'(MaxSeeds);
    end
    row_overflow = 1'b0;
    for (int e = 0; e < NumEta; e++) begin
      number[e]   = row_base + base_t'(offset[e]);
      labelled[e] = s1_seed[e] && !number[e][LabelWidth];
      row_overflow |= s1_seed[e] && number[e][LabelWidth];
    end
  end

  assign event_overflow = (overflow_seen && !s1_first) || row_overflow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base          <= '0;
      overflow_seen <= 1'b0;
    end else if (s1_valid) begin
      base          <= next_base;
      overflow_seen <= event_overflow;
    end
  end

  // OUTPUT ROWS
  out_row_t   label_row;
  delay_row_t delay_row;

  always_comb begin
    label_row       = '0;
    label_row.first = s1_first;
    label_row.last  = s1_last;
    label_row.phi   = s1_phi;
    delay_row       = '0;
    delay_row.first = s1_first;
    delay_row.last  = s1_last;
    delay_row.phi   = s1_phi;
    delay_row.tower = s1_tower;
    for (int e = 0; e < NumEta; e++) begin
      label_row.tower[e].mask  = s1_mask[e];
      label_row.tower[e].valid = labelled[e];
      label_row.tower[e].id    = labelled[e] ? number[e][LabelWidth-1:0] : '0;
      delay_row.own[e].valid   = labelled[e];
      delay_row.own[e].id      = labelled[e] ? number[e][LabelWidth-1:0] : '0;
    end
  end

  logic                            out_valid_q;
  logic                            flag_valid_q;
  logic       [SlotIndexWidth-1:0] flag_slot_q;
  out_row_t                        out_row_q;
  delay_row_t                      delay_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      flag_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= s1_valid;
      flag_valid_q <= s1_valid && s1_last && event_overflow;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid) begin
      out_row_q   <= label_row;
      delay_row_q <= delay_row;
    end
    if (s1_valid && s1_last) begin
      flag_slot_q <= tag_q.seq[SlotIndexWidth-1:0];
    end
  end

  assign out_valid_o   = out_valid_q;
  assign out_row_o     = out_row_q;
  assign out_tag_o     = tag_q;
  assign delay_valid_o = out_valid_q;
  assign delay_row_o   = delay_row_q;
  assign flag_valid_o  = flag_valid_q;

  always_comb begin
    flag_o                     = '0;
    flag_o.slot                = flag_slot_q;
    flag_o.flags.seed_overflow = 1'b1;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic phi_t replay_phi(logic [RowIndexWidth-1:0] index);
    if (32'(index) < HaloRows) begin
      return phi_t'(32'(index) + NumPhi - HaloRows);
    end
    if (32'(index) < HaloRows + NumPhi) begin
      return phi_t'(32'(index) - HaloRows);
    end
    return phi_t'(32'(index) - HaloRows - NumPhi);
  endfunction

  function automatic bit labels_in_mask(cct_label_t [NumEta-1:0] row);
    for (int e = 0; e < NumEta; e++) begin
      if (row[e].valid && !row[e].mask) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial
    assert (NumPhi > 2 * HaloRows && 2 * HaloRows + NumPhi == ReplayRows)
    else $fatal(1, "replay halo does not match the frame");

  logic                     prev_in_valid;
  logic [RowIndexWidth-1:0] prev_index;
  logic                     prev_out_valid;
  phi_t                     prev_out_phi;
  phi_t                     replay_row_phi;
  logic                     replay_placed;
  logic                     replay_follows;
  logic                     labels_follow;
  logic                     labels_masked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_in_valid  <= 1'b0;
      prev_out_valid <= 1'b0;
    end else begin
      prev_in_valid  <= in_valid_i;
      prev_out_valid <= out_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_index   <= in_row_i.index;
    prev_out_phi <= out_row_o.phi;
  end

  assign replay_row_phi = replay_phi(in_row_i.index);
  assign replay_placed = in_row_i.first == (in_row_i.index == '0) && in_row_i.phi == replay_row_phi;
  assign replay_follows = prev_in_valid && in_row_i.index == prev_index + 1'b1;
  assign labels_follow = prev_out_valid && out_row_o.phi == prev_out_phi + 1'b1;
  assign labels_masked = labels_in_mask(out_row_o.tower);

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> replay_placed)
  else $error("replay row index, phi and first flag disagree");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_row_i.first |-> replay_follows)
  else $error("replay rows not consecutive");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_row_o.first |-> labels_follow)
  else $error("label rows not consecutive");
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> labels_masked)
  else $error("label outside the mask");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flag_valid_o |-> out_valid_o && out_row_o.last)
  else $error("overflow report away from the last row");

  // Seed rule by raster position
  // The order is taken from the phi numbers of the three rows, not from the seam flags of the
  // compare, so that a wrong flag shows up here.
  phi_t above_phi;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      above_phi <= centre_phi;
    end
  end

  function automatic bit outranks(et_t et, phi_t phi, int eta, et_t other_et, phi_t other_phi,
                                  int other_eta);
    return et > other_et || (et == other_et && (phi < other_phi || (phi == other_phi &&
        eta < other_eta)));
  endfunction

  logic [NumEta-1:0] raster_seed;
  logic [NumEta-1:0] plateau_seed;  // seed level with a later neighbour
  logic [NumEta-1:0] seam_tie_seed;  // seed in row 0 level with row 71
  logic [NumEta-1:0] seam_tie_loss;  // row 71 maximum that only a level row 0 stops

  always_comb begin
    for (int e = 0; e < NumEta; e++) begin
      et_t centre;
      bit  beaten;
      bit  higher;
      bit  level_above;
      bit  level_row;
      bit  level_left;
      bit  level_below;
      centre = row_centre[e].et;
      beaten = 1'b0;
      higher = 1'b0;
      level_above = 1'b0;
      level_row = 1'b0;
      level_left = 1'b0;
      level_below = 1'b0;
      for (int n = e - 1; n <= e + 1; n++) begin
        if (n >= 0 && n < int'(NumEta)) begin
          beaten |= outranks(row_above[n].et, above_phi, n, centre, centre_phi, e);
          beaten |= outranks(in_row_i.tower[n].et, in_row_i.phi, n, centre, centre_phi, e);
          higher |= row_above[n].et > centre || in_row_i.tower[n].et > centre;
          level_above |= row_above[n].et == centre;
          level_below |= in_row_i.tower[n].et == centre;
          if (n != e) begin
            beaten |= outranks(row_centre[n].et, centre_phi, n, centre, centre_phi, e);
            higher |= row_centre[n].et > centre;
            level_row |= row_centre[n].et == centre;
            level_left |= n < e && row_centre[n].et == centre;
          end
        end
      end
      raster_seed[e] = centre > tag_q.settings.nbr_thr && centre > tag_q.settings.seed_thr &&
          !beaten;
      plateau_seed[e] = seed[e] && (level_above || level_row || level_below);
      seam_tie_seed[e] = seed[e] && centre_phi == '0 && level_above;
      seam_tie_loss[e] = centre_phi == phi_t'(NumPhi - 1) && mask[e] &&
          centre > tag_q.settings.seed_thr && !higher && !level_above && !level_left &&
          level_below;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) centre_valid |-> seed == raster_seed)
  else $error("seeds of row %0d differ from the raster order rule", centre_phi);

  cover_plateau_seed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) centre_valid && |plateau_seed);
  cover_seam_tie_seed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) centre_valid && |seam_tie_seed);
  cover_seam_tie_loss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) centre_valid && |seam_tie_loss);

  // Event order
  localparam int unsigned LabelOffset = HaloRows + 3;  // label row 0, two cycles after its centre
  localparam int unsigned OrderAgeWidth = $clog2(LabelOffset + 2);
  localparam logic [OrderAgeWidth-1:0] OrderIdle = '1;

  logic     [OrderAgeWidth-1:0] order_age_q;  // cycles since the marker row, saturating
  cct_tag_t                     order_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_age_q <= OrderIdle;
    end else if (in_valid_i && in_row_i.first) begin
      order_age_q <= OrderAgeWidth'(1);
    end else if (order_age_q != OrderIdle) begin
      order_age_q <= order_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_row_i.first) begin
      order_tag_q <= in_tag_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_valid_o && out_row_o.first) == (32'(order_age_q) == LabelOffset))
  else $error("first label row not %0d cycles after the event's first replay row", LabelOffset);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_valid_o && out_row_o.first) |-> out_tag_o == order_tag_q)
  else $error("first label row of event %0d carries another event's tag", out_tag_o.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_row_i.first |-> 32'(order_age_q) > LabelOffset)
  else $error("next event before the first label row of the previous one");
`endif

endmodule
