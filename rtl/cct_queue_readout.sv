// Final-label readout of a closed queue window and its exact unconverged flag.
module cct_queue_readout
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter type out_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      logic [RowIndexWidth-1:0] index;
      cct_label_t [Cfg.num_eta-1:0] tower;
    },
    parameter int unsigned CopyWidth = 2,
    localparam int unsigned NumEta = Cfg.num_eta
) (
    input logic clk_i,
    input logic rst_ni,

    // Window close
    input logic                     start_i,
    input logic     [CopyWidth-1:0] copy_i,
    input cct_tag_t                 tag_i,

    // Frame read port
    output logic           [CopyWidth-1:0] read_copy_o,
    output cct_queue_row_t                 read_row_o,
    input  cct_label_t     [   NumEta-1:0] read_data_i,

    // Final labels
    output logic     out_valid_o,
    output out_row_t out_row_o,
    output cct_tag_t out_tag_o,

    // Unconverged flag
    output logic             flag_valid_o,
    output cct_flag_report_t flag_o
);

  localparam int unsigned ReadFirst = NumPhi - (ReadoutRows - NumPhi) / 2;  // row 68
  localparam cct_queue_row_t RowFirst = queue_row(ReadFirst);

  typedef cct_label_t [NumEta-1:0] label_row_t;

  // READ SEQUENCE
  // Rows 68 to 71, 0 to 71 and 0 to 3, so every pair of adjacent rows passes at least once.
  logic                               read_now;
  logic           [RowIndexWidth-1:0] read_index;
  phi_t                               read_phi;
  logic           [    CopyWidth-1:0] read_copy;
  cct_queue_row_t                     read_row;
  logic                               rd_active_q;
  logic           [RowIndexWidth-1:0] rd_index_q;
  cct_queue_row_t                     rd_row_q;
  phi_t                               rd_phi_q;
  logic           [    CopyWidth-1:0] rd_copy_q;

  assign read_now   = start_i || rd_active_q;
  assign read_copy  = start_i ? copy_i : rd_copy_q;
  assign read_row   = start_i ? RowFirst : rd_row_q;
  assign read_phi   = start_i ? phi_t'(ReadFirst) : rd_phi_q;
  assign read_index = start_i ? '0 : rd_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_index_q  <= '0;
      rd_row_q    <= '0;
      rd_phi_q    <= '0;
      rd_copy_q   <= '0;
    end else if (read_now) begin
      rd_active_q <= read_index != RowIndexWidth'(ReadoutRows - 1);
      rd_index_q  <= read_index + 1'b1;
      rd_row_q    <= queue_row_next(read_row);
      rd_phi_q    <= (read_phi == phi_t'(NumPhi - 1)) ? '0 : read_phi + 1'b1;
      rd_copy_q   <= read_copy;
    end
  end

  assign read_copy_o = read_copy;
  assign read_row_o  = read_row;

  // OUTPUT ROW
  logic     out_valid_q;
  out_row_t out_row_q;
  cct_tag_t out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= read_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_now) begin
      out_row_q       <= '0;
      out_row_q.first <= read_index == '0;
      out_row_q.last  <= read_index == RowIndexWidth'(ReadoutRows - 1);
      out_row_q.phi   <= read_phi;
      out_row_q.index <= read_index;
      out_row_q.tower <= read_data_i;
    end
    if (start_i) begin
      out_tag_q <= tag_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_row_o   = out_row_q;
  assign out_tag_o   = out_tag_q;

  // FIXED-POINT TEST
  // Two mask towers next to each other must carry the same label, or both none. A row is tested
  // against itself along eta and against the row read before it at eta - 1 to eta + 1.
  function automatic logic differ(cct_label_t a, cct_label_t b);
    return a.mask && b.mask && (a.valid != b.valid || (a.valid && a.id != b.id));
  endfunction

  function automatic logic row_unsettled(label_row_t row, label_row_t above, logic has_above);
    logic bad;
    bad = 1'b0;
    for (int e = 0; e < int'(NumEta); e++) begin
      if (e + 1 < int'(NumEta)) begin
        bad |= differ(row[e], row[e+1]);
      end
      for (int d = -1; d <= 1; d++) begin
        if (has_above && e + d >= 0 && e + d < int'(NumEta)) begin
          bad |= differ(row[e], above[e+d]);
        end
      end
    end
    return bad;
  endfunction

  label_row_t above_q;
  logic       test_valid_q;
  logic       test_last_q;
  logic       test_bad_q;
  logic       seen_bad_q;

  always_ff @(posedge clk_i) begin
    if (out_valid_q) begin
      above_q <= out_row_q.tower;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_valid_q <= 1'b0;
      test_last_q  <= 1'b0;
      test_bad_q   <= 1'b0;
      seen_bad_q   <= 1'b0;
    end else begin
      test_valid_q <= out_valid_q;
      test_last_q  <= out_valid_q && out_row_q.last;
      test_bad_q   <= out_valid_q && row_unsettled(out_row_q.tower, above_q, !out_row_q.first);
      if (start_i) begin
        seen_bad_q <= 1'b0;
      end else if (test_valid_q) begin
        seen_bad_q <= seen_bad_q || test_bad_q;
      end
    end
  end

  // FLAG
  logic             flag_valid_q;
  cct_flag_report_t flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_valid_q <= 1'b0;
    end else begin
      flag_valid_q <= test_valid_q && test_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (test_valid_q && test_last_q) begin
      flag_q                   <= '0;
      flag_q.slot              <= out_tag_q.seq[SlotIndexWidth-1:0];
      flag_q.flags.unconverged <= seen_bad_q || test_bad_q;
    end
  end

  assign flag_valid_o = flag_valid_q;
  assign flag_o       = flag_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ReadoutRows <= Cfg.slot_cycles && ReadFirst < NumPhi)
    else $fatal(1, "readout longer than the slot");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !rd_active_q)
  else $error("readout still running at the next window close");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> !out_valid_q && !test_valid_q && !flag_valid_q)
  else $error("flag of the previous readout still in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q && !out_row_q.last |=> out_valid_q)
  else $error("gap in the readout");
`endif

endmodule
