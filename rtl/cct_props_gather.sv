// Seed-centric gather of shares and box sums, one row of seeds per cycle.
module cct_props_gather
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter type in_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      logic [RowIndexWidth-1:0] index;
      logic parity;
      struct packed {
        cct_label_t     label;
        cct_own_label_t own;
        cct_tower_t     tower;
        struct packed {
          logic                           valid;
          logic [4:0]                     position;
          et_t                            part;
          logic [CentroidWeightWidth-1:0] weight;
        } [1:0] share;
      } [Cfg.num_eta-1:0] tower;
    },
    parameter type out_row_t = struct packed {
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
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    in_valid_i,
    input in_row_t in_row_i,

    output logic     out_valid_o,
    output out_row_t out_row_o
);

  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned NumSlots = NumEta / 2;
  localparam out_row_t OutProbe = '0;
  localparam int unsigned ShareSumWidth = $bits(OutProbe.slot[0].share_sum);
  localparam int unsigned WeightSumWidth = $bits(OutProbe.slot[0].weight_sum);
  localparam int unsigned MomentWidth = $bits(OutProbe.slot[0].eta_moment);
  localparam int unsigned CoreWidth = $bits(OutProbe.slot[0].core_et);
  localparam in_row_t InProbe = '0;
  localparam int unsigned PositionWidth = $bits(InProbe.tower[0].share[0].position);
  localparam int unsigned WeightWidth = $bits(InProbe.tower[0].share[0].weight);

  typedef type (InProbe.tower) tower_row_t;
  typedef type (InProbe.tower[0].share) share_pair_t;

  typedef struct packed {
    share_pair_t share;
    logic        sat;
  } offer_t;

  localparam int unsigned ShareReach = 2;  // 5x5 shares
  localparam int unsigned ShareSpan = 2 * ShareReach + 1;
  localparam int unsigned BoxReach = 4;  // 9x9 isolation box
  localparam int unsigned WindowRows = 2 * BoxReach + 1;
  localparam int unsigned Centre = BoxReach;
  localparam int unsigned FirstIndex = (ReadoutRows - NumPhi) / 2;
  localparam int unsigned LastIndex = FirstIndex + NumPhi - 1;

  localparam int unsigned PartialWidth = EtWidth + 3;  // five shares
  localparam int unsigned WeightPartialWidth = WeightWidth + 3;
  localparam int unsigned Column3Width = EtWidth + 2;
  localparam int unsigned Column5Width = EtWidth + 3;
  localparam int unsigned Column9Width = EtWidth + 4;
  localparam int unsigned Box5Width = EtWidth + 5;
  localparam int unsigned Box9Width = EtWidth + 7;
  localparam int unsigned IsoMax = (1 << IsoWidth) - 1;

  typedef struct packed {
    logic parity;
    logic last;
    phi_t phi;
  } meta_t;

  typedef struct packed {
    logic [Column3Width-1:0] sum3;
    logic [Column5Width-1:0] sum5;
    logic [Column9Width-1:0] sum9;
  } column_t;  // one eta column over 3, 5 and 9 rows

  typedef struct packed {
    logic       valid;
    logic       high;
    label_id_t  id;
    et_t        et;
    cct_label_t label;
  } seat_t;

  // WINDOW
  // Rows c-4 to c+4 around the seed row c, the newest straight from the input. The rows are
  // packed arrays, because the layout flow's synthesis makes a memory of an unpacked shift
  // register and rejects it for its size.
  in_row_t [WindowRows-2:0] window_q;
  in_row_t [WindowRows-1:0] window;
  logic    [WindowRows-2:0] window_valid_q;

  always_comb begin
    for (int row = 0; row < WindowRows - 1; row++) begin
      window[row] = window_q[row];
    end
    window[WindowRows-1] = in_row_i;
  end

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < WindowRows - 1; row++) begin
      window_q[row] <= window[row+1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
    end else begin
      window_valid_q <= {in_valid_i, window_valid_q[WindowRows-2:1]};
    end
  end

  // Shares of a tower
  function automatic offer_t offer_at(tower_row_t towers, int eta);
    offer_t offer;
    offer = '0;
    if (eta >= 0 && eta < NumEta) begin
      offer.share = towers[eta].share;
      offer.sat   = towers[eta].tower.sat;
    end
    return offer;
  endfunction

  // SHARES TO EACH SEED
  logic                                                          valid1_q;
  meta_t                                                         meta1_q;
  seat_t   [NumSlots-1:0]                                        seat1_q;
  logic    [NumSlots-1:0][ShareSpan-1:0][      PartialWidth-1:0] column_sum1_q;
  logic    [NumSlots-1:0][ShareSpan-1:0][WeightPartialWidth-1:0] column_weight1_q;
  logic    [NumSlots-1:0][ShareSpan-1:0][WeightPartialWidth-1:0] row_weight1_q;
  logic    [NumSlots-1:0]                                        share_sat1_q;
  column_t [  NumEta-1:0]                                        columns_q;

  always_ff @(posedge clk_i) begin
    meta1_q.parity <= window[Centre].parity;
    meta1_q.last   <= window[Centre].index == RowIndexWidth'(LastIndex);
    meta1_q.phi    <= window[Centre].phi;

    for (int slot = 0; slot < NumSlots; slot++) begin
      logic high;
      int seed_eta;
      logic [ShareSpan-1:0][PartialWidth-1:0] column_sum;
      logic [ShareSpan-1:0][WeightPartialWidth-1:0] column_weight;
      logic [ShareSpan-1:0][WeightPartialWidth-1:0] row_weight;
      logic sat;

      high = window[Centre].tower[2*slot+1].own.valid;
      seed_eta = high ? 2 * slot + 1 : 2 * slot;
      seat1_q[slot].valid <= window[Centre].tower[2*slot].own.valid || high;
      seat1_q[slot].high  <= high;
      seat1_q[slot].id    <= window[Centre].tower[seed_eta].own.id;
      seat1_q[slot].et    <= window[Centre].tower[seed_eta].tower.et;
      seat1_q[slot].label <= window[Centre].tower[seed_eta].label;

      // A tower at offset (dphi, deta) from the seed names the seed at (-dphi, -deta).
      column_sum = '0;
      column_weight = '0;
      row_weight = '0;
      sat = 1'b0;
      for (int row = 0; row < ShareSpan; row++) begin
        for (int column = 0; column < ShareSpan; column++) begin
          offer_t offer;
          logic [PositionWidth-1:0] position;
          logic [1:0] hit;
          et_t part;
          logic [WeightWidth-1:0] weight;
          offer = high ?
              offer_at(window[Centre-ShareReach+row].tower, 2 * slot + column - ShareReach + 1) :
              offer_at(window[Centre-ShareReach+row].tower, 2 * slot + column - ShareReach);
          position = PositionWidth'((ShareSpan - 1 - row) * ShareSpan + (ShareSpan - 1 - column));

          for (int index = 0; index < 2; index++) begin
            hit[index] = offer.share[index].valid && offer.share[index].position == position;
          end
          part = (hit[0] ? offer.share[0].part : '0) | (hit[1] ? offer.share[1].part : '0);
          weight = (hit[0] ? offer.share[0].weight : '0) | (hit[1] ? offer.share[1].weight : '0);
          sat = sat || (|hit && offer.sat);
          column_sum[column] += PartialWidth'(part);
          column_weight[column] += WeightPartialWidth'(weight);
          row_weight[row] += WeightPartialWidth'(weight);
        end
      end
      column_sum1_q[slot] <= column_sum;
      column_weight1_q[slot] <= column_weight;
      row_weight1_q[slot] <= row_weight;
      share_sat1_q[slot] <= sat;
    end

    // Column sums for the boxes
    for (int eta = 0; eta < NumEta; eta++) begin
      logic [Column3Width-1:0] sum3;
      logic [Column5Width-1:0] sum5;
      logic [Column9Width-1:0] sum9;
      sum3 = '0;
      sum5 = '0;
      sum9 = '0;
      for (int row = 0; row < WindowRows; row++) begin
        int distance;
        distance = (row > Centre) ? row - Centre : Centre - row;
        if (distance <= 1) begin
          sum3 += Column3Width'(window[row].tower[eta].tower.et);
        end
        if (distance <= 2) begin
          sum5 += Column5Width'(window[row].tower[eta].tower.et);
        end
        sum9 += Column9Width'(window[row].tower[eta].tower.et);
      end
      columns_q[eta].sum3 <= sum3;
      columns_q[eta].sum5 <= sum5;
      columns_q[eta].sum9 <= sum9;
    end
  end

  // SEED SUMS AND BOXES
  function automatic column_t column_at(column_t [NumEta-1:0] columns, int eta);
    if (eta >= 0 && eta < NumEta) begin
      return columns[eta];
    end
    return '0;
  endfunction

  logic                                   valid2_q;
  meta_t                                  meta2_q;
  out_row_t                               row2_q;
  logic     [NumSlots-1:0][CoreWidth-1:0] core2_q;
  logic     [NumSlots-1:0][Box5Width-1:0] box5_q;
  logic     [NumSlots-1:0][Box9Width-1:0] box9_q;

  // Moment from partial sums
  function automatic logic [MomentWidth-1:0] moment(
      logic [WeightPartialWidth-1:0] minus2, logic [WeightPartialWidth-1:0] minus1,
      logic [WeightPartialWidth-1:0] plus1, logic [WeightPartialWidth-1:0] plus2);
    return (MomentWidth'(plus2) << 1) - (MomentWidth'(minus2) << 1) + MomentWidth'(plus1) -
        MomentWidth'(minus1);
  endfunction

  always_ff @(posedge clk_i) begin
    meta2_q <= meta1_q;
    row2_q  <= '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      logic [ShareSumWidth-1:0] total;
      logic [WeightSumWidth-1:0] weight_total;
      logic [CoreWidth-1:0] core;
      logic [Box5Width-1:0] box5;
      logic [Box9Width-1:0] box9;

      total = '0;
      weight_total = '0;
      for (int column = 0; column < ShareSpan; column++) begin
        total += ShareSumWidth'(column_sum1_q[slot][column]);
        weight_total += WeightSumWidth'(column_weight1_q[slot][column]);
      end
      row2_q.slot[slot].valid <= seat1_q[slot].valid;
      row2_q.slot[slot].high <= seat1_q[slot].high;
      row2_q.slot[slot].id <= seat1_q[slot].id;
      row2_q.slot[slot].et <= seat1_q[slot].et;
      row2_q.slot[slot].label <= seat1_q[slot].label;
      row2_q.slot[slot].share_sum <= total;
      row2_q.slot[slot].weight_sum <= weight_total;
      row2_q.slot[slot].eta_moment <= moment(
          column_weight1_q[slot][0],
          column_weight1_q[slot][1],
          column_weight1_q[slot][3],
          column_weight1_q[slot][4]
      );
      row2_q.slot[slot].phi_moment <= moment(
          row_weight1_q[slot][0],
          row_weight1_q[slot][1],
          row_weight1_q[slot][3],
          row_weight1_q[slot][4]
      );
      row2_q.slot[slot].share_sat <= share_sat1_q[slot];

      // Columns are taken around both towers of the pair and chosen by the seed position.
      core = '0;
      box5 = '0;
      box9 = '0;
      for (int offset = -int'(BoxReach); offset <= int'(BoxReach); offset++) begin
        column_t column;
        column = seat1_q[slot].high ? column_at(columns_q, 2 * slot + offset + 1) :
            column_at(columns_q, 2 * slot + offset);
        if (offset >= -1 && offset <= 1) begin
          core += CoreWidth'(column.sum3);
        end
        if (offset >= -2 && offset <= 2) begin
          box5 += Box5Width'(column.sum5);
        end
        box9 += Box9Width'(column.sum9);
      end
      core2_q[slot] <= core;
      box5_q[slot]  <= box5;
      box9_q[slot]  <= box9;
    end
  end

  // ISOLATION AND OUTPUT
  always_ff @(posedge clk_i) begin
    out_row_o        <= row2_q;
    out_row_o.parity <= meta2_q.parity;
    out_row_o.last   <= meta2_q.last;
    out_row_o.phi    <= meta2_q.phi;
    for (int slot = 0; slot < NumSlots; slot++) begin
      logic [Box9Width-1:0] ring;
      ring = box9_q[slot] - Box9Width'(box5_q[slot]);
      out_row_o.slot[slot].core_et <= core2_q[slot];
      out_row_o.slot[slot].iso <= (ring > Box9Width'(IsoMax)) ? IsoWidth'(IsoMax) : IsoWidth'(ring);
    end
  end

  // VALID CHAIN
  logic seed_row_ok;

  assign seed_row_ok = window_valid_q[Centre] && window[Centre].index >= RowIndexWidth'(FirstIndex) &&
      window[Centre].index <= RowIndexWidth'(LastIndex);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q    <= 1'b0;
      valid2_q    <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      valid1_q    <= seed_row_ok;
      valid2_q    <= valid1_q;
      out_valid_o <= valid2_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Window holds one event
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   seed_row_ok |-> &window_valid_q && in_valid_i &&
                   in_row_i.index == window[Centre].index + RowIndexWidth'(BoxReach))
  else $error("gather window not filled");
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_pair
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     seed_row_ok |-> !(window[Centre].tower[2*slot].own.valid &&
                     window[Centre].tower[2*slot+1].own.valid))
    else $error("two seeds in one pair of towers");
  end
`endif

endmodule
