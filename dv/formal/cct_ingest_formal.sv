// Proof harness of the ingest event timer: T0 spacing, event numbers and the aligned-row tag.
module cct_ingest_formal
  import cct_pkg::*;
#(
    parameter int unsigned NumLanes = 1
) (
    input logic                                        clk_i,
    input logic          [NumLanes-1:0][LaneWidth-1:0] lane_data_i,
    input logic          [NumLanes-1:0]                lane_valid_i,
    input logic          [NumLanes-1:0]                lane_start_i,
    input logic          [NumLanes-1:0]                lane_enable_i,
    input logic                                        resync_i,
    input cct_settings_t                               settings_active_i,
    input cct_settings_t                               settings_shadow_i,
    input logic                                        commit_pending_i,
    input logic                                        bank_i
);

  localparam int unsigned NumEta = NumLanes * TowersPerLane;
  localparam cct_cfg_t Cfg = cct_formal_pkg::unit_cfg(NumEta);
  localparam int unsigned Offset = IngestRowOut;
  localparam int unsigned Entries = 2;
  localparam int unsigned AgeWidth = $clog2(Offset + NumPhi + 1);
  localparam int unsigned CycleWidth = $clog2(SlotCycles);
  localparam int unsigned GapWidth = $clog2(SlotCycles + 1);

  typedef logic [CycleWidth-1:0] cycle_t;

  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    cct_raw_tower_t [NumEta-1:0] tower;
  } row_t;

  // RESET
  // The register starts low in the proof only, so every trace begins with one reset cycle.
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // UNIT
  logic     t0;
  cct_tag_t t0_tag;
  logic     row_valid;
  row_t     row;
  cct_tag_t row_tag;

  cct_ingest #(
      .Cfg  (Cfg),
      .row_t(row_t)
  ) u_ingest (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lane_data_i      (lane_data_i),
      .lane_valid_i     (lane_valid_i),
      .lane_start_i     (lane_start_i),
      .lane_enable_i    (lane_enable_i),
      .resync_i         (resync_i),
      .settings_active_i(settings_active_i),
      .settings_shadow_i(settings_shadow_i),
      .commit_pending_i (commit_pending_i),
      .bank_i           (bank_i),
      .commit_apply_o   (),
      .locked_o         (),
      .ever_locked_o    (),
      .resync_active_o  (),
      .phase_o          (),
      .lane_skew_o      (),
      .lane_err_o       (),
      .lane_accept_o    (),
      .t0_o             (t0),
      .t0_tag_o         (t0_tag),
      .row_valid_o      (row_valid),
      .row_o            (row),
      .row_tag_o        (row_tag),
      .lane_fail_valid_o(),
      .lane_fail_o      (),
      .flag_valid_o     (),
      .flag_o           ()
  );

  // T0 HISTORY
  cycle_t                since_q;  // cycles since the last T0, saturating at all ones
  seq_t                  count_q;  // T0 pulses since reset
  logic   [GapWidth-1:0] since_slot;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_q <= '1;
      count_q <= '0;
    end else if (t0) begin
      since_q <= cycle_t'(1);
      count_q <= count_q + 1'b1;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  assign since_slot = (32'(since_q) < SlotCycles) ? GapWidth'(since_q) : GapWidth'(SlotCycles);

  // REFERENCE
  logic                                 expect_valid;
  logic                                 expect_first;
  logic                                 expect_last;
  cct_tag_t                             expect_tag;
  logic     [Entries-1:0]               live;
  logic     [Entries-1:0][AgeWidth-1:0] age;
  cct_tag_t [Entries-1:0]               tags;

  cct_order_ref #(
      .Offset (Offset),
      .Rows   (NumPhi),
      .Entries(Entries),
      .Slot   (SlotCycles),
      .tag_t  (cct_tag_t)
  ) u_ref (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_first_i(t0),
      .in_tag_i  (t0_tag),
      .since_i   (since_slot),
      .valid_o   (expect_valid),
      .first_o   (expect_first),
      .last_o    (expect_last),
      .tag_o     (expect_tag),
      .live_o    (live),
      .age_o     (age),
      .tags_o    (tags)
  );

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // T0 pulses at least one slot apart, numbered from zero after reset, one number each
      assert (!t0 || 32'(since_q) >= SlotCycles);
      assert (!t0 || t0_tag.seq == count_q);

      // Aligned rows of every event once, at T0+17 to T0+88, with the T0 tag on the first row
      assert (row_valid == expect_valid);
      if (row_valid) begin
        assert (row.first == expect_first);
        assert (row.last == expect_last);
      end
      if (row_valid && row.first) begin
        assert (row_tag == expect_tag);
      end
    end
  end

  // Unit state against the history, for the induction
  always_comb begin
    if (rst_ni) begin
      assert (u_ingest.seq_q == count_q);
      assert (u_ingest.since_t0_q == since_q);
      assert (u_ingest.emit_cycle_q == since_q);
      if (u_ingest.frame_run_q) begin
        if (32'(since_q) < SlotCycles) begin
          assert (32'(u_ingest.frame_cycle_q) == (32'(since_q) + 1) % SlotCycles);
        end else begin
          assert (u_ingest.frame_cycle_q == cycle_t'(1));
        end
      end
      for (int i = 0; i < int'(Entries); i++) begin
        if (live[i] && 32'(age[i]) < SlotCycles) begin
          assert (u_ingest.row_tag_q == tags[i]);
        end
      end
    end
  end

endmodule
