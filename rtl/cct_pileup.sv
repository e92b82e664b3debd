// Pile-up density per eta ring, subtraction and the 88-row frame replay.
module cct_pileup
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    localparam int unsigned NumEta = Cfg.num_eta,
    localparam int unsigned NumLanes = Cfg.num_lanes,
    parameter type in_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      cct_tower_t [NumEta-1:0] tower;
    },
    parameter type out_row_t = struct packed {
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

    input logic                    in_valid_i,
    input in_row_t                 in_row_i,
    input cct_tag_t                in_tag_i,
    input logic                    lane_fail_valid_i,
    input logic     [NumLanes-1:0] lane_fail_i,

    output logic                                       out_valid_o,
    output out_row_t                                   out_row_o,
    output cct_tag_t                                   out_tag_o,
    output logic                                       density_valid_o,
    output logic             [NumEta-1:0][EtWidth-1:0] density_o,
    output logic                                       flag_valid_o,
    output cct_flag_report_t                           flag_o
);

  // SIZES
  localparam int unsigned TowerBits = $bits(cct_tower_t);
  localparam int unsigned RowBits = NumEta * TowerBits;
  localparam int unsigned SumWidth = $clog2(NumPhi * EtMax + 1);
  localparam int unsigned CountWidth = $clog2(NumPhi + 1);
  localparam int unsigned RecipShift = 16;
  localparam int unsigned RecipWidth = RecipShift + 1;  // R[1] is 65536
  localparam int unsigned HaloRows = 8;
  localparam int unsigned TailStart = NumPhi + HaloRows;  // first replay index of the tail
  localparam int unsigned IndexWidth = $clog2(ReplayRows);
  localparam int unsigned TailWidth = $clog2(HaloRows);

  typedef logic [NumPhi:0][RecipWidth-1:0] recip_table_t;

  function automatic recip_table_t recip_values();
    recip_table_t values;
    values[0] = '0;
    for (int n = 1; n <= NumPhi; n++) begin
      values[n] = RecipWidth'((1 << RecipShift) / n);
    end
    return values;
  endfunction

  localparam recip_table_t Recip = recip_values();

  function automatic logic [NumEta-1:0] ring_fail(logic [NumLanes-1:0] lanes);
    logic [NumEta-1:0] rings;
    for (int e = 0; e < NumEta; e++) begin
      rings[e] = lanes[e/TowersPerLane];
    end
    return rings;
  endfunction

  // INPUT REGISTER
  logic     row_valid_q;
  in_row_t  row_q;
  cct_tag_t event_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      row_q <= in_row_i;
    end
    if (in_valid_i && in_row_i.first) begin
      event_tag_q <= in_tag_i;
    end
  end

  // FRAME STORE
  logic                 frame_rd_en;
  phi_t                 frame_rd_addr;
  logic [  RowBits-1:0] frame_rd_data;
  logic                 tail_wr_en;
  logic [TailWidth-1:0] tail_wr_addr;
  logic                 tail_rd_en;
  logic [TailWidth-1:0] tail_rd_addr;
  logic [  RowBits-1:0] tail_rd_data;

  cct_ram_1r1w #(
      .Depth(NumPhi),
      .Width(RowBits)
  ) u_frame (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (row_valid_q),
      .wr_addr_i(row_q.phi),
      .wr_data_i(row_q.tower),
      .rd_en_i  (frame_rd_en),
      .rd_addr_i(frame_rd_addr),
      .rd_data_o(frame_rd_data)
  );

  // Rows 0 to 7 are copied here on their main replay read, because the next event
  // overwrites them in the frame before the tail of this replay.
  cct_ram_1r1w #(
      .Depth(HaloRows),
      .Width(RowBits)
  ) u_tail (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (tail_wr_en),
      .wr_addr_i(tail_wr_addr),
      .wr_data_i(frame_rd_data),
      .rd_en_i  (tail_rd_en),
      .rd_addr_i(tail_rd_addr),
      .rd_data_o(tail_rd_data)
  );

  // RING SUMS
  logic [NumEta-1:0][  SumWidth-1:0] sum_q;
  logic [NumEta-1:0][CountWidth-1:0] count_q;
  logic [NumEta-1:0]                 sat_q;

  always_ff @(posedge clk_i) begin
    if (row_valid_q) begin
      for (int e = 0; e < NumEta; e++) begin
        logic below;
        below = !row_q.tower[e].sat && row_q.tower[e].et < event_tag_q.settings.pu_cut;
        sum_q[e]   <= (row_q.first ? '0 : sum_q[e]) + (below ? SumWidth'(row_q.tower[e].et) : '0);
        count_q[e] <= (row_q.first ? '0 : count_q[e]) + CountWidth'(below);
        sat_q[e]   <= (!row_q.first && sat_q[e]) || row_q.tower[e].sat;
      end
    end
  end

  // LANE FAILURE MASK
  logic [NumLanes-1:0] fail_q;
  logic                fail_seen_q;
  logic                density_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= '0;
      fail_seen_q <= 1'b0;
    end else if (lane_fail_valid_i) begin
      fail_q <= lane_fail_i;
      fail_seen_q <= 1'b1;
    end else if (density_load) begin
      fail_seen_q <= 1'b0;
    end
  end

  // DENSITY
  // The ring sums are read here well before the next event's first row reloads them.
  logic                                          sums_done_q;
  logic                                          recip_valid_q;
  logic             [NumEta-1:0][RecipWidth-1:0] recip_q;
  logic             [NumEta-1:0]                 event_fail;
  logic             [NumEta-1:0][   EtWidth-1:0] density_q;
  logic                                          density_valid_q;
  cct_flag_report_t                              flag_q;

  // A resync frame is empty whatever calibration made of its zero input words.
  assign event_fail   = ring_fail(fail_q) | {NumEta{event_tag_q.resync}};
  assign density_load = recip_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_done_q <= 1'b0;
      recip_valid_q <= 1'b0;
      density_valid_q <= 1'b0;
    end else begin
      sums_done_q <= row_valid_q && row_q.last;
      recip_valid_q <= sums_done_q;
      density_valid_q <= density_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sums_done_q) begin
      for (int e = 0; e < NumEta; e++) begin
        recip_q[e] <= Recip[count_q[e]];
      end
    end
    if (density_load) begin
      for (int e = 0; e < NumEta; e++) begin
        logic [SumWidth+RecipWidth-1:0] product;
        product = (SumWidth + RecipWidth)'(sum_q[e]) * (SumWidth + RecipWidth)'(recip_q[e]);
        density_q[e] <= event_fail[e] ? '0 : EtWidth'(product >> RecipShift);
      end
      flag_q.slot  <= event_tag_q.seq[SlotIndexWidth-1:0];
      flag_q.flags <= '{sat: |(sat_q & ~event_fail), default: '0};
    end
  end

  assign density_valid_o = density_valid_q;
  assign density_o       = density_q;
  assign flag_valid_o    = density_valid_q;
  assign flag_o          = flag_q;

  // REPLAY CONTROL
  logic                      replay_active_q;
  logic     [IndexWidth-1:0] replay_index_q;
  logic     [    NumEta-1:0] replay_fail_q;
  cct_tag_t                  replay_tag_q;
  phi_t                      replay_phi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_active_q <= 1'b0;
      replay_index_q  <= '0;
    end else if (density_load) begin
      replay_active_q <= 1'b1;
      replay_index_q  <= '0;
    end else if (replay_active_q) begin
      replay_active_q <= 32'(replay_index_q) != ReplayRows - 1;
      replay_index_q  <= replay_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (density_load) begin
      replay_fail_q <= event_fail;
      replay_tag_q  <= event_tag_q;
    end
  end

  always_comb begin
    if (32'(replay_index_q) < HaloRows) begin
      replay_phi = phi_t'(32'(replay_index_q) + NumPhi - HaloRows);
    end else if (32'(replay_index_q) < TailStart) begin
      replay_phi = phi_t'(32'(replay_index_q) - HaloRows);
    end else begin
      replay_phi = phi_t'(32'(replay_index_q) - TailStart);
    end
  end

  assign frame_rd_en   = replay_active_q && 32'(replay_index_q) < TailStart;
  assign frame_rd_addr = replay_phi;
  assign tail_rd_en    = replay_active_q && 32'(replay_index_q) >= TailStart;
  assign tail_rd_addr  = replay_phi[TailWidth-1:0];

  // REPLAY READ STAGE
  logic                  read_valid_q;
  logic [IndexWidth-1:0] read_index_q;
  phi_t                  read_phi_q;
  logic                  read_tail_q;
  logic                  read_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= replay_active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_index_q <= replay_index_q;
    read_phi_q   <= replay_phi;
    read_tail_q  <= 32'(replay_index_q) >= TailStart;
    read_copy_q  <= 32'(replay_index_q) >= HaloRows && 32'(replay_index_q) < 2 * HaloRows;
  end

  assign tail_wr_en   = read_valid_q && read_copy_q;
  assign tail_wr_addr = read_phi_q[TailWidth-1:0];

  // SUBTRACTION
  cct_tower_t [NumEta-1:0] read_towers;
  logic                    out_valid_q;
  out_row_t                out_row_q;

  assign read_towers = read_tail_q ? tail_rd_data : frame_rd_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      out_row_q.first <= read_index_q == '0;
      out_row_q.last  <= 32'(read_index_q) == ReplayRows - 1;
      out_row_q.phi   <= read_phi_q;
      out_row_q.index <= RowIndexWidth'(read_index_q);
      for (int e = 0; e < NumEta; e++) begin
        cct_tower_t raw;
        raw = replay_fail_q[e] ? '0 : read_towers[e];
        out_row_q.raw[e] <= raw;
        if (raw.sat) begin
          out_row_q.tower[e] <= '{sat: 1'b1, et: et_t'(EtMax)};
        end else if (raw.et > density_q[e]) begin
          out_row_q.tower[e] <= '{sat: 1'b0, et: raw.et - density_q[e]};
        end else begin
          out_row_q.tower[e] <= '0;
        end
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_row_o   = out_row_q;
  assign out_tag_o   = replay_tag_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (cfg_ok(Cfg))
    else $fatal(1, "configuration out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_q && !row_q.last |=> row_valid_q && !row_q.first &&
      row_q.phi == $past(
      row_q.phi
  ) + 1'b1)
  else $error("calibrated rows not consecutive");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_q |-> row_q.first == (row_q.phi == '0) && row_q.last == (32'(row_q.phi) == NumPhi - 1))
  else $error("first or last marker on the wrong row");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_q && row_q.first |-> !sums_done_q && !recip_valid_q)
  else $error("next event arrived while the ring sums were read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) density_load |-> fail_seen_q)
  else $error("lane-failure mask missing at the density");

  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_fail_valid_i |-> !fail_seen_q)
  else $error("second lane-failure mask before the density");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      density_load |-> !replay_active_q && !read_valid_q)
  else $error("replay of the previous event still running");

  // Rows of the frame that the pending or running replay has not yet read in its main pass.
  // A write must never land on one of them. Events 90 cycles apart leave eight cycles between
  // the main read of row r and the next event's write of it.
  logic [NumPhi-1:0] unread_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q <= '0;
    end else begin
      for (int r = 0; r < NumPhi; r++) begin
        if (row_valid_q && row_q.last) begin
          unread_q[r] <= 1'b1;
        end else if (frame_rd_en && 32'(replay_index_q) >= HaloRows && 32'(frame_rd_addr) == r) begin
          unread_q[r] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_q |-> !unread_q[row_q.phi])
  else $error("frame write overtook the previous event's replay");

  // Event order
  localparam int unsigned ReplayOffset = NumPhi + 5;  // replay row 0 out, after the density
  localparam int unsigned OrderAgeWidth = $clog2(ReplayOffset + 2);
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
      (out_valid_o && out_row_o.first) == (32'(order_age_q) == ReplayOffset))
  else $error("first replay row not %0d cycles after the event's first row", ReplayOffset);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_valid_o && out_row_o.first) |-> out_tag_o == order_tag_q)
  else $error("first replay row of event %0d carries another event's tag", out_tag_o.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_row_i.first |-> 32'(order_age_q) > ReplayOffset)
  else $error("next event before the first replay row of the previous one");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_row_o.first |-> out_tag_o == $past(
      out_tag_o
  ))
  else $error("tag of event %0d changed inside the event", out_tag_o.seq);
`endif

endmodule
