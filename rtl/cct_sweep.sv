// One directional label sweep over an event frame, one phi row per cycle.
module cct_sweep
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter type row_t = struct packed {
      logic                         first;
      logic                         last;
      phi_t                         phi;
      cct_label_t [Cfg.num_eta-1:0] tower;
    },
    parameter bit Forward = 1'b1,
    parameter int unsigned BreakRow = 0,  // first row of this pass
    parameter int unsigned NextBreak = 0,  // first row of the pass that reads the buffer
    parameter bit UseSeam = 1'b1,
    parameter bit Buffered = 1'b1,
    localparam int unsigned NumEta = Cfg.num_eta
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     in_valid_i,
    input  row_t     in_row_i,
    input  cct_tag_t in_tag_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the seam towers are read
    input  row_t     in_seam_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     out_valid_o,
    output row_t     out_row_o,
    output cct_tag_t out_tag_o,
    output row_t     out_seam_o
);

  localparam int unsigned ThermWidth = Cfg.max_seeds;
  localparam int unsigned PosWidth = $clog2(NumPhi);
  localparam int unsigned RowBits = NumEta * $bits(cct_label_t);
  localparam logic [PosWidth-1:0] LastPos = PosWidth'(NumPhi - 1);
  localparam phi_t FirstPhi = phi_t'(BreakRow);
  localparam phi_t LastPhi = phi_t'(ring_step(BreakRow, !Forward));

  typedef logic [ThermWidth-1:0] therm_t;
  typedef therm_t [NumEta-1:0] therm_row_t;
  typedef cct_label_t [NumEta-1:0] label_row_t;
  typedef logic [PosWidth-1:0] pos_t;

  // RING ORDER
  function automatic int unsigned ring_step(int unsigned row, bit up);
    return up ? (row + 1) % NumPhi : (row + NumPhi - 1) % NumPhi;
  endfunction

  // Row position in a pass
  function automatic int unsigned ring_position(int unsigned row, int unsigned start, bit up);
    return up ? (row + NumPhi - start) % NumPhi : (start + NumPhi - row) % NumPhi;
  endfunction

  // NEXT PASS READ SCHEDULE
  localparam bit NextForward = !Forward;
  localparam int unsigned NextSeam = ring_step(NextBreak, !NextForward);

  // Write-to-read lag of a row
  function automatic int read_lag(int unsigned row);
    return int'(ring_position(row, NextBreak, NextForward)) -
        int'(ring_position(row, BreakRow, Forward));
  endfunction

  function automatic int read_start();
    int lead;
    lead = int'(ring_position(NextSeam, BreakRow, Forward)) + 1;
    for (int unsigned row = 0; row < NumPhi; row++) begin
      if (1 - read_lag(row) > lead) begin
        lead = 1 - read_lag(row);
      end
    end
    return lead;
  endfunction

  // Least read-to-overwrite margin
  function automatic int overwrite_margin();
    int margin;
    margin = int'(Cfg.slot_cycles);
    for (int unsigned row = 0; row < NumPhi; row++) begin
      if (int'(Cfg.slot_cycles) - read_start() - read_lag(row) < margin) begin
        margin = int'(Cfg.slot_cycles) - read_start() - read_lag(row);
      end
    end
    return margin;
  endfunction

  // LABEL CODES
  // Inside the loop a label l is the thermometer code with bits l..0 set and no label is
  // zero, so the maximum of two labels is their OR.
  function automatic therm_row_t decode(label_row_t row);
    therm_row_t therm;
    for (int e = 0; e < NumEta; e++) begin
      for (int j = 0; j < ThermWidth; j++) begin
        therm[e][j] = row[e].valid && 32'(row[e].id) >= j;
      end
    end
    return therm;
  endfunction

  function automatic label_id_t highest(therm_t therm);
    label_id_t id;
    id = '0;
    for (int j = 0; j < ThermWidth; j++) begin
      if (therm[j] && (j == ThermWidth - 1 || !therm[j+1])) begin
        id |= label_id_t'(j);
      end
    end
    return id;
  endfunction

  function automatic therm_row_t dilate(therm_row_t row);
    therm_row_t wide;
    for (int e = 0; e < NumEta; e++) begin
      wide[e] = row[e];
      if (e > 0) begin
        wide[e] |= row[e-1];
      end
      if (e < NumEta - 1) begin
        wide[e] |= row[e+1];
      end
    end
    return wide;
  endfunction

  // Segmented OR-scan in both directions, log depth. A tower outside the mask has a zero
  // value and a zero pass bit, so it ends the run on either side.
  function automatic therm_row_t run_max(therm_row_t value, logic [NumEta-1:0] run);
    therm_row_t              rise;
    therm_row_t              fall;
    logic       [NumEta-1:0] rise_pass;
    logic       [NumEta-1:0] fall_pass;
    rise      = value;
    fall      = value;
    rise_pass = run;
    fall_pass = run;
    for (int span = 1; span < NumEta; span *= 2) begin
      for (int e = NumEta - 1; e >= span; e--) begin
        if (rise_pass[e]) begin
          rise[e] |= rise[e-span];
        end
        rise_pass[e] &= rise_pass[e-span];
      end
      for (int e = 0; e < NumEta - span; e++) begin
        if (fall_pass[e]) begin
          fall[e] |= fall[e+span];
        end
        fall_pass[e] &= fall_pass[e+span];
      end
    end
    for (int e = 0; e < NumEta; e++) begin
      rise[e] |= fall[e];
    end
    return rise;
  endfunction

  // INPUT STAGE
  // The wrap row is dilated into the pass at both ends: the seam row with the first row
  // and this pass's own first output row with the last.
  logic       in_q_valid;
  logic       in_q_first;
  logic       in_q_last;
  phi_t       in_q_phi;
  label_row_t in_q_tower;
  label_row_t wrap_q;
  label_row_t wrap_row;
  label_row_t first_out;
  cct_tag_t   tag_q;

  always_comb begin
    wrap_row = '0;
    if (in_row_i.first) begin
      if (UseSeam) begin
        wrap_row = in_seam_i.tower;
      end
    end else if (in_row_i.last) begin
      wrap_row = first_out;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q_valid <= 1'b0;
      in_q_first <= 1'b0;
      in_q_last  <= 1'b0;
    end else begin
      in_q_valid <= in_valid_i;
      in_q_first <= in_valid_i && in_row_i.first;
      in_q_last  <= in_valid_i && in_row_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      in_q_phi   <= in_row_i.phi;
      in_q_tower <= in_row_i.tower;
      wrap_q     <= wrap_row;
    end
    if (in_valid_i && in_row_i.first) begin
      tag_q <= in_tag_i;
    end
  end

  // SWEEP LOOP
  // This is the only one-cycle recurrence in the unit. Decode sits before it and encode
  // after it, so the path from loop_therm back to itself is dilate, OR and the scan.
  therm_row_t              in_therm;
  therm_row_t              wrap_therm;
  therm_row_t              prev_therm;
  therm_row_t              merged;
  therm_row_t              loop_next;
  logic       [NumEta-1:0] in_mask;
  therm_row_t              loop_therm;
  logic       [NumEta-1:0] loop_mask;
  phi_t                    loop_phi;
  logic                    loop_valid;
  logic                    loop_first;
  logic                    loop_last;

  always_comb begin
    in_therm   = decode(in_q_tower);
    wrap_therm = dilate(decode(wrap_q));
    prev_therm = in_q_first ? '0 : dilate(loop_therm);
    for (int e = 0; e < NumEta; e++) begin
      in_mask[e] = in_q_tower[e].mask;
      merged[e]  = (in_therm[e] | wrap_therm[e] | prev_therm[e]) & {ThermWidth{in_mask[e]}};
    end
    loop_next = run_max(merged, in_mask);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_valid <= 1'b0;
      loop_first <= 1'b0;
      loop_last  <= 1'b0;
    end else begin
      loop_valid <= in_q_valid;
      loop_first <= in_q_first;
      loop_last  <= in_q_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_q_valid) begin
      loop_therm <= loop_next;
      loop_mask  <= in_mask;
      loop_phi   <= in_q_phi;
    end
  end

  // ENCODE
  label_row_t loop_out;

  always_comb begin
    for (int e = 0; e < NumEta; e++) begin
      loop_out[e].mask  = loop_mask[e];
      loop_out[e].valid = loop_therm[e][0];
      loop_out[e].id    = highest(loop_therm[e]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (loop_valid && loop_first) begin
      first_out <= loop_out;
    end
  end

  assign out_tag_o = tag_q;

  // OUTPUT
  if (Buffered) begin : g_buffered
    // FRAME BUFFER
    // Rows are stored at their phi. The next pass reads them in its own order from its break
    // row, starting ReadStart cycles after this pass writes its first row, which is the
    // earliest start at which every row is read at least one cycle after it is written.
    localparam int unsigned ReadStart = read_start();
    localparam int unsigned LeadWidth = $clog2(ReadStart + 1);

    logic                       lead_active;
    logic       [LeadWidth-1:0] lead_count;
    logic                       rd_active;
    pos_t                       rd_pos;
    phi_t                       rd_phi;
    logic                       out_valid_q;
    logic                       out_first_q;
    logic                       out_last_q;
    phi_t                       out_phi_q;
    label_row_t                 rd_tower;
    label_row_t                 seam_q;

    // READ SCHEDULE
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lead_active <= 1'b0;
        lead_count  <= '0;
        rd_active   <= 1'b0;
        rd_pos      <= '0;
        rd_phi      <= '0;
      end else begin
        if (loop_valid && loop_first) begin
          lead_active <= 1'b1;
          lead_count  <= LeadWidth'(1);
        end else if (lead_active) begin
          lead_active <= lead_count != LeadWidth'(ReadStart - 1);
          lead_count  <= lead_count + 1'b1;
        end

        if (lead_active && lead_count == LeadWidth'(ReadStart - 1)) begin
          rd_active <= 1'b1;
          rd_pos    <= '0;
          rd_phi    <= phi_t'(NextBreak);
        end else if (rd_active) begin
          rd_active <= rd_pos != LastPos;
          rd_pos    <= rd_pos + 1'b1;
          rd_phi    <= phi_t'(ring_step(int'(rd_phi), NextForward));
        end
      end
    end

    cct_ram_1r1w #(
        .Depth(NumPhi),
        .Width(RowBits)
    ) u_frame (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (loop_valid),
        .wr_addr_i(pos_t'(loop_phi)),
        .wr_data_i(loop_out),
        .rd_en_i  (rd_active),
        .rd_addr_i(pos_t'(rd_phi)),
        .rd_data_o(rd_tower)
    );

    // SEAM ROW
    // The next pass dilates its first row with its last input row, taken here as it is written.
    always_ff @(posedge clk_i) begin
      if (loop_valid && loop_phi == phi_t'(NextSeam)) begin
        seam_q <= loop_out;
      end
    end

    // READBACK
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
        out_first_q <= 1'b0;
        out_last_q  <= 1'b0;
      end else begin
        out_valid_q <= rd_active;
        out_first_q <= rd_active && rd_pos == '0;
        out_last_q  <= rd_active && rd_pos == LastPos;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_active) begin
        out_phi_q <= rd_phi;
      end
    end

    always_comb begin
      out_row_o        = '0;
      out_row_o.first  = out_first_q;
      out_row_o.last   = out_last_q;
      out_row_o.phi    = out_phi_q;
      out_row_o.tower  = rd_tower;
      out_seam_o       = '0;
      out_seam_o.phi   = phi_t'(NextSeam);
      out_seam_o.tower = seam_q;
    end

    assign out_valid_o = out_valid_q;

    // SCHEDULE CHECK
    if (overwrite_margin() < 1) begin : g_schedule_error
      $error("next event overwrites the frame buffer before the readback");
    end
  end else begin : g_stream
    logic       out_valid_q;
    logic       out_first_q;
    logic       out_last_q;
    phi_t       out_phi_q;
    label_row_t out_tower_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
        out_first_q <= 1'b0;
        out_last_q  <= 1'b0;
      end else begin
        out_valid_q <= loop_valid;
        out_first_q <= loop_valid && loop_first;
        out_last_q  <= loop_valid && loop_last;
      end
    end

    always_ff @(posedge clk_i) begin
      if (loop_valid) begin
        out_phi_q   <= loop_phi;
        out_tower_q <= loop_out;
      end
    end

    always_comb begin
      out_row_o       = '0;
      out_row_o.first = out_first_q;
      out_row_o.last  = out_last_q;
      out_row_o.phi   = out_phi_q;
      out_row_o.tower = out_tower_q;
    end

    assign out_valid_o = out_valid_q;
    assign out_seam_o  = out_row_o;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic bit labels_in_mask(label_row_t row);
    for (int e = 0; e < NumEta; e++) begin
      if (row[e].valid && !row[e].mask) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit labels_grow(label_row_t old_row, label_row_t new_row);
    for (int e = 0; e < NumEta; e++) begin
      if (new_row[e].mask != old_row[e].mask) begin
        return 1'b0;
      end
      if (old_row[e].valid && !(new_row[e].valid && new_row[e].id >= old_row[e].id)) begin
        return 1'b0;
      end
    end
    return labels_in_mask(new_row);
  endfunction

  function automatic bit is_thermometer(therm_row_t row);
    for (int e = 0; e < NumEta; e++) begin
      if ((row[e] & (row[e] + 1'b1)) != '0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic phi_t next_phi(phi_t phi);
    return phi_t'(ring_step(int'(phi), Forward));
  endfunction

  logic       in_order;
  logic       in_follows;
  logic       in_masked;
  logic       loop_grows;
  logic       loop_coded;
  logic       prev_in_valid;
  phi_t       prev_in_phi;
  logic       prev_out_valid;
  label_row_t loop_in;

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
    prev_in_phi <= in_row_i.phi;
    if (in_q_valid) begin
      loop_in <= in_q_tower;
    end
  end

  assign in_order = in_row_i.first == (in_row_i.phi == FirstPhi) &&
      in_row_i.last == (in_row_i.phi == LastPhi);
  assign in_follows = prev_in_valid && in_row_i.phi == next_phi(prev_in_phi);
  assign in_masked = labels_in_mask(in_row_i.tower);
  assign loop_grows = labels_grow(loop_in, loop_out);
  assign loop_coded = is_thermometer(loop_therm);

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_order && in_masked)
  else $error("input row out of order or labelled outside the mask");
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_row_i.first |-> in_follows)
  else $error("input rows not consecutive");
  assert property (@(posedge clk_i) disable iff (!rst_ni) loop_valid |-> loop_grows)
  else $error("sweep lowered a label or labelled outside the mask");
  assert property (@(posedge clk_i) disable iff (!rst_ni) loop_valid |-> loop_coded)
  else $error("loop value is not a thermometer code");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_row_o.first |-> prev_out_valid)
  else $error("output rows not consecutive");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_row_o.first || out_row_o.last) |-> out_valid_o)
  else $error("row marker without a valid row");

  // Event order
  localparam int unsigned PassOffset = Buffered ? read_start() + 3 : 3;  // first row in to out
  localparam int unsigned OrderAgeWidth = $clog2(PassOffset + 2);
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
      (out_valid_o && out_row_o.first) == (32'(order_age_q) == PassOffset))
  else $error("first pass row not %0d cycles after the event's first input row", PassOffset);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_valid_o && out_row_o.first) |-> out_tag_o == order_tag_q)
  else $error("first pass row of event %0d carries another event's tag", out_tag_o.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_row_i.first |-> 32'(order_age_q) > PassOffset)
  else $error("next event before the first pass row of the previous one");

  // Frame buffer order
  if (Buffered) begin : g_buffered_check
    // Unread rows by phi
    logic [NumPhi-1:0] unread;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unread <= '0;
      end else begin
        if (g_buffered.rd_active) begin
          unread[g_buffered.rd_phi] <= 1'b0;
        end
        if (loop_valid) begin
          unread[loop_phi] <= 1'b1;
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) loop_valid |-> !unread[loop_phi])
    else $error("frame write overtakes the pending readback");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_buffered.rd_active |-> unread[g_buffered.rd_phi])
    else $error("readback of a row that was not written");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        loop_valid && loop_first |-> !g_buffered.lead_active)
    else $error("next event starts before the readback is scheduled");
    assert property (@(posedge clk_i) disable iff (!rst_ni) loop_valid && loop_last |-> loop_phi == LastPhi)
    else $error("pass ends on another row than its seam row");
  end
`endif

endmodule
