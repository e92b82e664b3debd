// Spy readout: streams one captured buffer as a packet on the 64-bit spy port.
module cct_csr_spy_readout
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    localparam int unsigned NumLanes = Cfg.num_lanes,
    localparam int unsigned LaneWords = Cfg.num_phi + 2,
    localparam int unsigned LaneAddrWidth = $clog2(LaneWords),
    localparam int unsigned BeatAddrWidth = $clog2(FrameBeats)
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands from the register block
    input  logic read_in_i,
    input  logic read_out_i,
    output logic reading_o,
    output logic read_sel_o,

    // Descriptor
    input seq_t                 event_seq_i,
    input bcid_t                event_bcid_i,
    input logic  [NumLanes-1:0] fail_mask_i,
    input logic  [NumLanes-1:0] header_mask_i,

    // Buffer reads, one cycle latency
    output logic [     NumLanes-1:0]                in_rd_en_o,
    output logic [LaneAddrWidth-1:0]                in_rd_addr_o,
    input  logic [     NumLanes-1:0][LaneWidth-1:0] in_rd_data_i,
    output logic [              1:0]                out_rd_en_o,    // low and high half of a beat
    output logic [BeatAddrWidth-1:0]                out_rd_addr_o,
    input  logic [              1:0][ SpyWidth-1:0] out_rd_data_i,

    // Spy stream
    output logic [SpyWidth-1:0] spy_tdata_o,
    output logic                spy_tvalid_o,
    input  logic                spy_tready_i,
    output logic                spy_tlast_o
);

  localparam int unsigned LaneWidthSel = (NumLanes > 1) ? $clog2(NumLanes) : 1;
  localparam int unsigned OuterWidth = (LaneWidthSel > BeatAddrWidth) ? LaneWidthSel : BeatAddrWidth;
  localparam int unsigned InnerWidth = LaneAddrWidth;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrWidth = $clog2(FifoDepth);
  localparam int unsigned FifoCountWidth = FifoPtrWidth + 1;
  localparam logic [7:0] MarkerIn = 8'h5A;
  localparam logic [7:0] MarkerOut = 8'h5B;
  localparam int unsigned FailLsb = 28;
  localparam int unsigned HeaderLsb = 38;
  localparam int unsigned MarkerLsb = 56;

  typedef logic [OuterWidth-1:0] outer_t;
  typedef logic [InnerWidth-1:0] inner_t;

  typedef struct packed {
    logic   desc;   // descriptor word
    logic   last;
    outer_t outer;  // lane, or beat of the output buffer
    logic   half;   // upper half of a beat
  } fetch_t;

  typedef struct packed {
    logic                last;
    logic [SpyWidth-1:0] data;
  } word_t;

  // PACKET STATE
  logic   reading_q;
  logic   sel_out_q;
  logic   issue_desc_q;
  logic   issue_done_q;
  outer_t outer_q;
  inner_t inner_q;
  outer_t outer_last;
  inner_t inner_last;
  logic   issue;
  logic   issue_last;
  logic   start;
  logic   finish;

  assign start = read_in_i || read_out_i;
  assign outer_last = sel_out_q ? outer_t'(FrameBeats - 1) : outer_t'(NumLanes - 1);
  assign inner_last = sel_out_q ? inner_t'(1) : inner_t'(LaneWords - 1);
  assign issue_last = !issue_desc_q && outer_q == outer_last && inner_q == inner_last;

  // FIFO CREDIT
  logic   [FifoCountWidth-1:0] count_q;
  logic                        fetch_valid_q;
  fetch_t                      fetch_q;
  logic                        pop;
  logic                        push;

  assign issue = reading_q && !issue_done_q && 32'(count_q) + 32'(fetch_valid_q) < FifoDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q    <= 1'b0;
      sel_out_q    <= 1'b0;
      issue_desc_q <= 1'b0;
      issue_done_q <= 1'b0;
      outer_q      <= '0;
      inner_q      <= '0;
    end else if (start) begin
      reading_q    <= 1'b1;
      sel_out_q    <= read_out_i;
      issue_desc_q <= 1'b1;
      issue_done_q <= 1'b0;
      outer_q      <= '0;
      inner_q      <= '0;
    end else begin
      if (finish) begin
        reading_q <= 1'b0;
      end
      if (issue) begin
        issue_desc_q <= 1'b0;
        if (issue_last) begin
          issue_done_q <= 1'b1;
        end
        if (!issue_desc_q) begin
          if (inner_q == inner_last) begin
            inner_q <= '0;
            outer_q <= outer_q + 1'b1;
          end else begin
            inner_q <= inner_q + 1'b1;
          end
        end
      end
    end
  end

  // BUFFER READ
  always_comb begin
    in_rd_en_o  = '0;
    out_rd_en_o = '0;
    if (issue && !issue_desc_q) begin
      if (sel_out_q) begin
        out_rd_en_o[inner_q[0]] = 1'b1;
      end else begin
        in_rd_en_o[outer_q[LaneWidthSel-1:0]] = 1'b1;
      end
    end
  end

  assign in_rd_addr_o  = inner_q;
  assign out_rd_addr_o = outer_q[BeatAddrWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_q       <= '0;
    end else begin
      fetch_valid_q <= issue;
      if (issue) begin
        fetch_q.desc  <= issue_desc_q;
        fetch_q.last  <= issue_last;
        fetch_q.outer <= outer_q;
        fetch_q.half  <= inner_q[0];
      end
    end
  end

  // WORD FORMAT
  logic  [    SpyWidth-1:0] descriptor;
  logic  [LaneWidthSel-1:0] fetch_lane;
  word_t                    word;

  always_comb begin
    descriptor = '0;
    descriptor[SeqWidth-1:0] = event_seq_i;
    descriptor[SeqWidth+:BcidWidth] = event_bcid_i;
    descriptor[MarkerLsb+:8] = sel_out_q ? MarkerOut : MarkerIn;
    if (!sel_out_q) begin
      descriptor[FailLsb+:NumLanes]   = fail_mask_i;
      descriptor[HeaderLsb+:NumLanes] = header_mask_i;
    end
  end

  assign fetch_lane = fetch_q.outer[LaneWidthSel-1:0];

  always_comb begin
    word.last = fetch_q.last;
    if (fetch_q.desc) begin
      word.data = descriptor;
    end else if (sel_out_q) begin
      word.data = out_rd_data_i[fetch_q.half];
    end else if (header_mask_i[fetch_lane]) begin
      word.data = in_rd_data_i[fetch_lane];
    end else begin
      word.data = '0;
    end
  end

  // OUTPUT FIFO
  word_t                    fifo_q      [FifoDepth];
  logic  [FifoPtrWidth-1:0] write_ptr_q;
  logic  [FifoPtrWidth-1:0] read_ptr_q;
  word_t                    head;

  assign push = fetch_valid_q;
  assign pop = spy_tvalid_o && spy_tready_i;
  assign head = fifo_q[read_ptr_q];
  assign finish = pop && head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      count_q <= count_q + FifoCountWidth'(push) - FifoCountWidth'(pop);
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_q[write_ptr_q] <= word;
    end
  end

  assign spy_tvalid_o = count_q != '0;
  assign spy_tdata_o  = head.data;
  assign spy_tlast_o  = spy_tvalid_o && head.last;
  assign reading_o    = reading_q;
  assign read_sel_o   = reading_q && sel_out_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (cfg_ok(Cfg) && (1 << FifoPtrWidth) == FifoDepth)
    else $fatal(1, "configuration out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) spy_tvalid_o && !spy_tready_i |=>
                   spy_tvalid_o && $stable(
      spy_tdata_o
  ) && $stable(
      spy_tlast_o
  ))
  else $error("spy word changed under backpressure");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !reading_q)
  else $error("readout started while one is running");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_in_i && read_out_i))
  else $error("both buffers requested at once");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= FifoDepth)
  else $error("readout FIFO overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push && count_q == FifoCountWidth'(FifoDepth)))
  else $error("word pushed into a full readout FIFO");
  assert property (@(posedge clk_i) disable iff (!rst_ni) spy_tvalid_o |-> reading_q)
  else $error("spy word outside a readout");
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> 32'(outer_q) <= 32'(outer_last))
  else $error("readout address past the buffer");
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> issue_done_q && !fetch_valid_q &&
                   count_q == FifoCountWidth'(1))
  else $error("last spy word sent with words still queued");
  assert property (@(posedge clk_i) disable iff (!rst_ni) reading_q && spy_tvalid_o && !finish |=>
                   spy_tvalid_o)
  else $error("gap inside a spy packet");
`endif

endmodule
