// Proof harness of the cluster unit's delay line: event order, tag and parity into the properties.
module cct_split_delay_formal
  import cct_pkg::*;
#(
    parameter int unsigned NumEta = 4
) (
    input logic                        clk_i,
    input logic                        start_i,
    input cct_label_t     [NumEta-1:0] label_i,
    input cct_tag_t                    tag_i,
    input logic                        delay_valid_i,
    input logic                        delay_first_i,
    input logic                        delay_last_i,
    input phi_t                        delay_phi_i,
    input cct_tower_t     [NumEta-1:0] delay_tower_i,
    input cct_own_label_t [NumEta-1:0] delay_own_i
);

  localparam cct_cfg_t Cfg = cct_formal_pkg::unit_cfg(NumEta);
  localparam int unsigned HaloRows = (ReadoutRows - NumPhi) / 2;
  localparam int unsigned Offset = 1;
  localparam int unsigned Entries = 2;
  localparam int unsigned AgeWidth = $clog2(Offset + ReadoutRows + 1);

  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    cct_tower_t [NumEta-1:0]     tower;
    cct_own_label_t [NumEta-1:0] own;
  } delay_row_t;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    logic [6:0]              index;
    cct_label_t [NumEta-1:0] tower;
  } final_row_t;

  typedef struct packed {
    cct_label_t     label;
    cct_own_label_t own;
    cct_tower_t     tower;
  } readout_tower_t;

  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    logic [6:0]                  index;
    logic                        parity;
    readout_tower_t [NumEta-1:0] tower;
  } readout_row_t;

  // RESET
  // The register starts low in the proof only, so every trace begins with one reset cycle.
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // FINAL-LABEL READOUT AND REFERENCE
  // Rows 68 to 71, 0 to 71 and 0 to 3 by readout index.
  logic                                   in_valid;
  logic                                   in_first;
  logic                                   in_last;
  logic       [        6:0]               in_index;
  phi_t                                   in_phi;
  final_row_t                             in_row;
  delay_row_t                             delay_row;
  logic                                   expect_valid;
  logic                                   expect_first;
  logic                                   expect_last;
  cct_tag_t                               expect_tag;
  logic       [Entries-1:0]               live;
  logic       [Entries-1:0][AgeWidth-1:0] age;
  cct_tag_t   [Entries-1:0]               tags;

  cct_row_order #(
      .Rows    (ReadoutRows),
      .HaloRows(HaloRows),
      .Offset  (Offset),
      .OutRows (ReadoutRows),
      .Entries (Entries),
      .Slot    (SlotCycles),
      .tag_t   (cct_tag_t)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .tag_i         (tag_i),
      .valid_o       (in_valid),
      .first_o       (in_first),
      .last_o        (in_last),
      .index_o       (in_index),
      .phi_o         (in_phi),
      .expect_valid_o(expect_valid),
      .expect_first_o(expect_first),
      .expect_last_o (expect_last),
      .expect_tag_o  (expect_tag),
      .live_o        (live),
      .age_o         (age),
      .tags_o        (tags)
  );

  always_comb begin
    in_row          = '0;
    in_row.first    = in_first;
    in_row.last     = in_last;
    in_row.phi      = in_phi;
    in_row.index    = in_index;
    in_row.tower    = label_i;
    delay_row       = '0;
    delay_row.first = delay_first_i;
    delay_row.last  = delay_last_i;
    delay_row.phi   = delay_phi_i;
    delay_row.tower = delay_tower_i;
    delay_row.own   = delay_own_i;
  end

  // UNIT
  logic         row_valid;
  readout_row_t row;
  logic         event_valid;
  logic         event_parity;
  cct_tag_t     event_tag;

  cct_split_delay #(
      .Cfg        (Cfg),
      .delay_row_t(delay_row_t),
      .final_row_t(final_row_t),
      .out_row_t  (readout_row_t)
  ) u_delay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .delay_valid_i (delay_valid_i),
      .delay_row_i   (delay_row),
      .final_valid_i (in_valid),
      .final_row_i   (in_row),
      .final_tag_i   (tag_i),
      .row_valid_o   (row_valid),
      .row_o         (row),
      .event_valid_o (event_valid),
      .event_parity_o(event_parity),
      .event_tag_o   (event_tag),
      .seed_phi_o    ()
  );

  // BANKS
  // Events take the property banks in turn, the first after reset bank 1.
  logic parity_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      parity_q <= 1'b0;
    end else if (in_first) begin
      parity_q <= !parity_q;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Readout rows of every event once, in order, one cycle later, in the event's bank
      assert (row_valid == expect_valid);
      if (row_valid) begin
        assert (row.first == expect_first);
        assert (row.last == expect_last);
        assert (row.parity == parity_q);
      end

      // One event pulse per event beside its first row, with its tag and bank
      assert (event_valid == expect_first);
      if (event_valid) begin
        assert (event_tag == expect_tag);
        assert (event_parity == parity_q);
      end

      // Unit state, for the induction
      assert (u_delay.parity_q == parity_q);
    end
  end

endmodule
