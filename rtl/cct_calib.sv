// Tower calibration with shadow and active gain, offset and mask tables.
module cct_calib
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    localparam int unsigned NumEta = Cfg.num_eta,
    parameter type in_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      cct_raw_tower_t [NumEta-1:0] tower;
    },
    parameter type out_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      cct_tower_t [NumEta-1:0] tower;
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     in_valid_i,
    input  in_row_t  in_row_i,
    input  cct_tag_t in_tag_i,
    output logic     out_valid_o,
    output out_row_t out_row_o,
    output cct_tag_t out_tag_o,

    input  logic                      tbl_wr_en_i,
    input  logic [TableAddrWidth-1:0] tbl_wr_addr_i,
    input  logic [              31:0] tbl_wr_data_i,
    input  logic [               3:0] tbl_wr_strb_i,
    input  logic                      tbl_rd_en_i,
    input  logic [TableAddrWidth-1:0] tbl_rd_addr_i,
    output logic [              31:0] tbl_rd_data_o,
    input  logic                      copy_now_i,
    output logic                      copy_done_o
);

  // TABLE LAYOUT
  localparam int unsigned EntryWidth = GainWidth + OffsetWidth;
  localparam int unsigned ProductWidth = EtWidth + GainWidth;
  localparam int unsigned ScaledWidth = ProductWidth - GainFracBits;
  localparam int unsigned SumWidth = ScaledWidth + 2;  // sign and carry
  localparam int unsigned SegmentWidth = $clog2(NumSegments);
  localparam int unsigned MaskWordBits = 32;
  localparam logic [1:0] CalWindow = 2'b01;  // words 0x400 to 0x7FF
  localparam logic [1:0] MaskWindow = 2'b10;  // words 0x800 to 0xBFF
  localparam logic [EntryWidth-1:0] EntryIdentity = EntryWidth'(1 << GainFracBits);

  typedef logic [NumEta-1:0][NumSegments-1:0][EntryWidth-1:0] cal_table_t;
  typedef logic [NumPhi-1:0][NumEta-1:0] mask_table_t;

  cal_table_t  cal_shadow_q;
  cal_table_t  cal_active_q;
  mask_table_t mask_shadow_q;
  mask_table_t mask_active_q;
  logic        bank_q;
  logic        copy_done_q;

  // TABLE ADDRESS DECODE
  typedef struct packed {
    logic       cal;
    logic       mask;
    logic       high;     // MASK_HI word
    logic [5:0] ring;
    logic [3:0] segment;
    logic [7:0] row;
  } table_sel_t;

  function automatic table_sel_t decode(logic [TableAddrWidth-1:0] addr);
    table_sel_t sel;
    sel.ring = addr[9:4];
    sel.segment = addr[3:0];
    sel.row = addr[8:1];
    sel.high = addr[0];
    sel.cal = addr[11:10] == CalWindow && 32'(sel.ring) < NumEta;
    sel.mask = addr[11:10] == MaskWindow && !addr[9] && 32'(sel.row) < NumPhi;
    return sel;
  endfunction

  table_sel_t wr_sel;
  table_sel_t rd_sel;

  assign wr_sel = decode(tbl_wr_addr_i);
  assign rd_sel = decode(tbl_rd_addr_i);

  // SHADOW WRITE AND COPY
  logic copy_on_first;
  logic copy;

  assign copy_on_first = in_valid_i && in_row_i.first && in_tag_i.bank != bank_q;
  assign copy = copy_on_first || copy_now_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumEta; r++) begin
        for (int s = 0; s < NumSegments; s++) begin
          cal_shadow_q[r][s] <= EntryIdentity;
        end
      end
      mask_shadow_q <= '0;
    end else if (tbl_wr_en_i) begin
      for (int r = 0; r < NumEta; r++) begin
        for (int s = 0; s < NumSegments; s++) begin
          for (int b = 0; b < 4; b++) begin
            if (wr_sel.cal && 32'(wr_sel.ring) == r && 32'(wr_sel.segment) == s &&
                tbl_wr_strb_i[b]) begin
              cal_shadow_q[r][s][8*b+:8] <= tbl_wr_data_i[8*b+:8];
            end
          end
        end
      end
      for (int p = 0; p < NumPhi; p++) begin
        for (int e = 0; e < NumEta; e++) begin
          if (wr_sel.mask && 32'(wr_sel.row) == p && wr_sel.high == (e >= MaskWordBits) &&
              tbl_wr_strb_i[(e%MaskWordBits)/8]) begin
            mask_shadow_q[p][e] <= tbl_wr_data_i[e%MaskWordBits];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumEta; r++) begin
        for (int s = 0; s < NumSegments; s++) begin
          cal_active_q[r][s] <= EntryIdentity;
        end
      end
      mask_active_q <= '0;
      bank_q <= 1'b0;
      copy_done_q <= 1'b0;
    end else begin
      if (copy) begin
        cal_active_q  <= cal_shadow_q;
        mask_active_q <= mask_shadow_q;
      end
      if (copy_on_first) begin
        bank_q <= in_tag_i.bank;
      end
      copy_done_q <= copy;
    end
  end

  assign copy_done_o = copy_done_q;

  // SHADOW READ
  logic [31:0] rd_word;

  always_comb begin
    rd_word = '0;
    if (rd_sel.cal) begin
      rd_word = cal_shadow_q[rd_sel.ring[$clog2(NumEta)-1:0]][rd_sel.segment];
    end else if (rd_sel.mask) begin
      for (int e = 0; e < NumEta; e++) begin
        if (rd_sel.high == (e >= MaskWordBits)) begin
          rd_word[e%MaskWordBits] = mask_shadow_q[rd_sel.row[PhiWidth-1:0]][e];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_rd_en_i) begin
      tbl_rd_data_o <= rd_word;
    end
  end

  // STAGE 1: INPUT
  // The copy lands on the same edge as the first row, so the lookup waits for stage 2.
  logic     s1_valid_q;
  in_row_t  s1_row_q;
  cct_tag_t s1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_row_q <= in_row_i;
    end
    if (in_valid_i && in_row_i.first) begin
      s1_tag_q <= in_tag_i;
    end
  end

  // STAGE 2: LOOKUP AND MULTIPLY
  logic                                    s2_valid_q;
  logic                                    s2_first_q;
  logic                                    s2_last_q;
  phi_t                                    s2_phi_q;
  cct_tag_t                                s2_tag_q;
  logic     [NumEta-1:0][ProductWidth-1:0] s2_product_q;
  logic     [NumEta-1:0][ OffsetWidth-1:0] s2_offset_q;
  logic     [NumEta-1:0]                   s2_sat_q;
  logic     [NumEta-1:0]                   s2_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_first_q <= s1_row_q.first;
      s2_last_q  <= s1_row_q.last;
      s2_phi_q   <= s1_row_q.phi;
      s2_mask_q  <= mask_active_q[s1_row_q.phi];
      for (int e = 0; e < NumEta; e++) begin
        logic [SegmentWidth-1:0] segment;
        logic [  EntryWidth-1:0] entry;
        segment = s1_row_q.tower[e].et[SegmentShift+:SegmentWidth];
        entry   = cal_active_q[e][segment];
        s2_product_q[e] <= ProductWidth'(s1_row_q.tower[e].et) * ProductWidth'(entry[GainWidth-1:0]);
        s2_offset_q[e] <= entry[EntryWidth-1-:OffsetWidth];
        s2_sat_q[e] <= s1_row_q.tower[e].sat;
      end
    end
    if (s1_valid_q && s1_row_q.first) begin
      s2_tag_q <= s1_tag_q;
    end
  end

  // STAGE 3: OFFSET AND CLAMP
  logic     out_valid_q;
  out_row_t out_row_q;
  cct_tag_t out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      out_row_q.first <= s2_first_q;
      out_row_q.last  <= s2_last_q;
      out_row_q.phi   <= s2_phi_q;
      for (int e = 0; e < NumEta; e++) begin
        logic signed [SumWidth-1:0] value;
        cct_tower_t                 tower;
        value = signed'(SumWidth'(s2_product_q[e][ProductWidth-1:GainFracBits])) +
            SumWidth'(signed'(s2_offset_q[e]));
        if (s2_mask_q[e]) begin
          tower = '0;
        end else if (s2_sat_q[e] || value > signed'(SumWidth'(EtMax))) begin
          tower = '{sat: 1'b1, et: et_t'(EtMax)};
        end else if (value < 0) begin
          tower = '0;
        end else begin
          tower = '{sat: 1'b0, et: value[EtWidth-1:0]};
        end
        out_row_q.tower[e] <= tower;
      end
    end
    if (s2_valid_q && s2_first_q) begin
      out_tag_q <= s2_tag_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_row_o   = out_row_q;
  assign out_tag_o   = out_tag_q;

  // UNUSED INPUTS
  logic unused_quality;

  always_comb begin
    unused_quality = 1'b0;
    for (int e = 0; e < NumEta; e++) begin
      unused_quality ^= ^s1_row_q.tower[e].quality;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (cfg_ok(Cfg))
    else $fatal(1, "configuration out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_on_first |-> !tbl_wr_en_i)
  else $error("shadow table written during a bank copy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> 32'(in_row_i.phi) < NumPhi)
  else $error("row index out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_row_i.first |-> !$isunknown(
      in_tag_i.bank
  ))
  else $error("first row without a bank bit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && !s1_row_q.last |-> in_valid_i && !in_row_i.first)
  else $error("row stream broken inside an event");

  // Event order
  logic [1:0] order_warm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_warm_q <= '0;
    end else if (32'(order_warm_q) < CalibLatency) begin
      order_warm_q <= order_warm_q + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(order_warm_q) == CalibLatency |-> out_valid_o == $past(
      in_valid_i, CalibLatency
  ) && (out_valid_o && out_row_o.first) == $past(
      in_valid_i && in_row_i.first, CalibLatency
  ))
  else $error("calibrated rows not %0d cycles after their input", CalibLatency);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_row_o.first |-> out_tag_o == $past(
      in_tag_i, CalibLatency
  ))
  else $error("calibrated event %0d leaves with another event's tag", out_tag_o.seq);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_row_o.first |-> out_tag_o == $past(
      out_tag_o
  ))
  else $error("tag of event %0d changed inside the event", out_tag_o.seq);
`endif

endmodule
