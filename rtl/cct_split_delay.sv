// Delay line of subtracted towers and own labels, read beside the final-label readout.
module cct_split_delay
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter int unsigned DelayEvents = 5,
    parameter type delay_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      cct_tower_t [Cfg.num_eta-1:0] tower;
      cct_own_label_t [Cfg.num_eta-1:0] own;
    },
    parameter type final_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      logic [RowIndexWidth-1:0] index;
      cct_label_t [Cfg.num_eta-1:0] tower;
    },
    parameter type out_row_t = struct packed {
      logic first;
      logic last;
      phi_t phi;
      logic [RowIndexWidth-1:0] index;
      logic parity;
      struct packed {
        cct_label_t     label;
        cct_own_label_t own;
        cct_tower_t     tower;
      } [Cfg.num_eta-1:0] tower;
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       delay_valid_i,
    input delay_row_t delay_row_i,

    input logic       final_valid_i,
    input final_row_t final_row_i,
    input cct_tag_t   final_tag_i,

    output logic     row_valid_o,
    output out_row_t row_o,

    // Once per event, first row
    output logic                    event_valid_o,
    output logic                    event_parity_o,
    output cct_tag_t                event_tag_o,
    output phi_t     [MaxSeeds-1:0] seed_phi_o
);

  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned Depth = DelayEvents * NumPhi;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned SlotWidth = (DelayEvents > 1) ? $clog2(DelayEvents) : 1;
  localparam int unsigned LastBase = Depth - NumPhi;
  localparam int unsigned TableWidth = MaxSeeds * PhiWidth;

  typedef struct packed {
    cct_own_label_t own;
    cct_tower_t     tower;
  } stored_t;

  typedef stored_t [NumEta-1:0] stored_row_t;

  // WRITE SIDE
  logic        [AddrWidth-1:0] write_base_q;
  logic        [SlotWidth-1:0] write_slot_q;
  logic        [AddrWidth-1:0] write_addr;
  stored_row_t                 write_data;

  always_comb begin
    write_addr = write_base_q + AddrWidth'(delay_row_i.phi);
    for (int eta = 0; eta < NumEta; eta++) begin
      write_data[eta].own   = delay_row_i.own[eta];
      write_data[eta].tower = delay_row_i.tower[eta];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_base_q <= '0;
      write_slot_q <= '0;
    end else if (delay_valid_i && delay_row_i.last) begin
      write_base_q <= (write_base_q == AddrWidth'(LastBase)) ? '0 :
          write_base_q + AddrWidth'(NumPhi);
      write_slot_q <= (write_slot_q == SlotWidth'(DelayEvents - 1)) ? '0 : write_slot_q + 1'b1;
    end
  end

  // SEED PHI TABLE
  // Seed rows by own label
  phi_t [MaxSeeds-1:0] seed_phi_q;
  phi_t [MaxSeeds-1:0] seed_phi_d;
  logic [MaxSeeds-1:0] seed_hit;

  always_comb begin
    for (int label = 0; label < MaxSeeds; label++) begin
      seed_hit[label] = 1'b0;
      for (int eta = 0; eta < NumEta; eta++) begin
        seed_hit[label] |= delay_row_i.own[eta].valid &&
            delay_row_i.own[eta].id == label_id_t'(label);
      end
      seed_phi_d[label] = seed_hit[label] ? delay_row_i.phi :
          (delay_row_i.first ? '0 : seed_phi_q[label]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (delay_valid_i) begin
      seed_phi_q <= seed_phi_d;
    end
  end

  // READ SIDE
  logic                        first_row;
  logic        [AddrWidth-1:0] read_base_q;
  logic        [SlotWidth-1:0] read_slot_q;
  logic        [AddrWidth-1:0] read_addr;
  stored_row_t                 read_data;
  logic                        parity_q;
  logic                        parity;

  assign first_row = final_valid_i && final_row_i.first;
  assign read_addr = read_base_q + AddrWidth'(final_row_i.phi);
  assign parity    = first_row ? !parity_q : parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_base_q <= '0;
      read_slot_q <= '0;
      parity_q    <= 1'b0;
    end else begin
      if (final_valid_i && final_row_i.last) begin
        read_base_q <= (read_base_q == AddrWidth'(LastBase)) ? '0 :
            read_base_q + AddrWidth'(NumPhi);
        read_slot_q <= (read_slot_q == SlotWidth'(DelayEvents - 1)) ? '0 : read_slot_q + 1'b1;
      end
      parity_q <= parity;
    end
  end

  // MEMORIES
  cct_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(stored_row_t))
  ) u_line (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (delay_valid_i),
      .wr_addr_i(write_addr),
      .wr_data_i(write_data),
      .rd_en_i  (final_valid_i),
      .rd_addr_i(read_addr),
      .rd_data_o(read_data)
  );

  logic [TableWidth-1:0] table_read;

  cct_ram_1r1w #(
      .Depth(DelayEvents),
      .Width(TableWidth)
  ) u_seed_phi (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (delay_valid_i && delay_row_i.last),
      .wr_addr_i(write_slot_q),
      .wr_data_i(seed_phi_d),
      .rd_en_i  (first_row),
      .rd_addr_i(read_slot_q),
      .rd_data_o(table_read)
  );

  assign seed_phi_o = table_read;

  // ALIGNED ROW
  logic                           row_first_q;
  logic                           row_last_q;
  phi_t                           row_phi_q;
  logic       [RowIndexWidth-1:0] row_index_q;
  logic                           row_parity_q;
  cct_label_t [       NumEta-1:0] row_label_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_o   <= 1'b0;
      event_valid_o <= 1'b0;
    end else begin
      row_valid_o   <= final_valid_i;
      event_valid_o <= first_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (final_valid_i) begin
      row_first_q  <= final_row_i.first;
      row_last_q   <= final_row_i.last;
      row_phi_q    <= final_row_i.phi;
      row_index_q  <= final_row_i.index;
      row_parity_q <= parity;
      row_label_q  <= final_row_i.tower;
    end
    if (first_row) begin
      event_tag_o    <= final_tag_i;
      event_parity_o <= parity;
    end
  end

  always_comb begin
    row_o        = '0;
    row_o.first  = row_first_q;
    row_o.last   = row_last_q;
    row_o.phi    = row_phi_q;
    row_o.index  = row_index_q;
    row_o.parity = row_parity_q;
    for (int eta = 0; eta < NumEta; eta++) begin
      row_o.tower[eta].label = row_label_q[eta];
      row_o.tower[eta].own   = read_data[eta].own;
      row_o.tower[eta].tower = read_data[eta].tower;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Events in the delay line
  int unsigned pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 0;
    end else begin
      pending_q <= pending_q + 32'(delay_valid_i && delay_row_i.last) -
          32'(final_valid_i && final_row_i.last);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   delay_valid_i && delay_row_i.first |-> pending_q < DelayEvents)
  else $error("delay line overwrites an event that has not been read out");
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_row |-> pending_q > 0)
  else $error("readout without a complete delay-line event");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   final_valid_i |-> final_row_i.first == (final_row_i.index == 0))
  else $error("readout first row is not index 0");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   final_valid_i && !final_row_i.last |=> final_valid_i &&
                   final_row_i.index == $past(
      final_row_i.index
  ) + 1)
  else $error("readout rows not consecutive");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   final_valid_i && final_row_i.last |-> final_row_i.index == RowIndexWidth'(ReadoutRows - 1))
  else $error("readout length");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   delay_valid_i && !delay_row_i.last |=> delay_valid_i &&
                   delay_row_i.phi == $past(
      delay_row_i.phi
  ) + 1)
  else $error("delay-line rows not consecutive");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   delay_valid_i |-> delay_row_i.first == (delay_row_i.phi == 0) &&
                   delay_row_i.last == (delay_row_i.phi == phi_t'(NumPhi - 1)))
  else $error("delay-line row markers");

  // Event order
  logic order_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_parity_q <= 1'b0;
    end else if (event_valid_o) begin
      order_parity_q <= event_parity_o;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_o == $past(
      final_valid_i
  ) && event_valid_o == $past(
      first_row
  ))
  else $error("readout rows not one cycle after the final labels");
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_valid_o |-> event_tag_o == $past(
      final_tag_i
  ) && row_o.first)
  else $error("event pulse of event %0d without its own tag", event_tag_o.seq);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   event_valid_o |-> event_parity_o != order_parity_q)
  else $error("event %0d takes the bank of the previous event", event_tag_o.seq);
`endif

endmodule
