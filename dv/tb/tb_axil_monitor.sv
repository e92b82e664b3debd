module tb_axil_monitor
  import tb_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] awaddr,
    input logic        awvalid,
    input logic        awready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        wvalid,
    input logic        wready,
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready,
    input logic [15:0] araddr,
    input logic        arvalid,
    input logic        arready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rvalid,
    input logic        rready
);

  // STATE
  longint        edge_index = 0;
  logic          rst_n_last = 1'b0;  // rst_n at the previous edge
  logic          rst_n_before = 1'b0;  // rst_n at the edge before that
  bit            was_reset = 1'b1;  // previous edge was inside the internal reset
  bit            opening = 1'b1;  // previous edge was the first after the internal reset

  bit            aw_alone = 1'b0;  // AW taken, W not yet
  bit            w_alone = 1'b0;  // W taken, AW not yet
  longint        alone_at;
  bit            write_owed = 1'b0;  // write accepted, response not yet taken
  longint        write_at;  // acceptance cycle
  bit            read_owed = 1'b0;
  longint        read_at;
  bit            write_taken_last = 1'b0;  // a write response was taken at the previous edge
  bit            read_taken_last = 1'b0;
  logic   [ 1:0] held_bresp;
  logic   [ 1:0] held_rresp;
  logic   [31:0] held_rdata;

  bit            aw_waiting = 1'b0;  // AWVALID high without AWREADY at the previous edge
  bit            w_waiting = 1'b0;
  bit            ar_waiting = 1'b0;
  logic   [15:0] held_awaddr;
  logic   [31:0] held_wdata;
  logic   [ 3:0] held_wstrb;
  logic   [15:0] held_araddr;

  // Port levels at the previous edge
  logic   [ 2:0] last_readies;  // awready, wready, arready
  logic   [ 2:0] last_valids;  // awvalid, wvalid, arvalid
  logic   [ 1:0] last_takers;  // bready, rready

  // TALLIES
  longint        checked_edges = 0;
  longint        joint_writes = 0;
  longint        aw_first_writes = 0;
  longint        w_first_writes = 0;
  longint        widest_split = 0;
  longint        reads = 0;
  longint        held_writes = 0;
  longint        held_reads = 0;
  longint        taken_after_response = 0;  // accepted in the cycle after a response was taken
  longint        reset_edges = 0;
  longint        cut_writes = 0;
  longint        withdrawn = 0;
  longint        dropped = 0;  // accepted, no response yet when the reset came

  function automatic void flag(input string rule, input string text);
    fail($sformatf("AXI monitor, %s: %s at cycle %0d", rule, text, edge_index));
  endfunction

  function automatic string levels();
    return $sformatf(
        "awvalid %0d awready %0d wvalid %0d wready %0d bvalid %0d bready %0d",
        awvalid,
        awready,
        wvalid,
        wready,
        bvalid,
        bready
    );
  endfunction

  function automatic bit legal_response(input logic [1:0] resp);
    return resp == 2'd0 || resp == 2'd2;
  endfunction

  // RESET
  // The internal reset covers every edge that samples rst_n low and the two edges after it.
  // Nothing may be offered then, and a pending response or half-taken write is forgotten.
  function automatic void check_reset();
    if (awready || wready || arready || bvalid || rvalid) begin
      flag("reset", $sformatf(
           "%s arready %0d rvalid %0d in the internal reset", levels(), arready, rvalid));
    end
    if (aw_alone || w_alone) cut_writes++;
    if (write_owed) begin
      if (edge_index > write_at + 2) withdrawn++;
      else dropped++;
    end
    if (read_owed) begin
      if (edge_index > read_at + 2) withdrawn++;
      else dropped++;
    end
    aw_alone         = 1'b0;
    w_alone          = 1'b0;
    write_owed       = 1'b0;
    read_owed        = 1'b0;
    write_taken_last = 1'b0;
    read_taken_last  = 1'b0;
    aw_waiting       = 1'b0;
    w_waiting        = 1'b0;
    ar_waiting       = 1'b0;
    reset_edges++;
  endfunction

  // MASTER HANDSHAKE
  // A presented channel stays presented with the same payload until its ready takes it. The
  // first edge after a reset has nothing to compare with.
  function automatic void check_master(input bit compare);
    if (compare && aw_waiting && (!awvalid || awaddr != held_awaddr)) begin
      flag("AXI4 handshake", $sformatf(
           "AW withdrawn or changed before AWREADY (awvalid %0d, awaddr 0x%04h, was 0x%04h)",
           awvalid,
           awaddr,
           held_awaddr
           ));
    end
    if (compare && w_waiting && (!wvalid || wdata != held_wdata || wstrb != held_wstrb)) begin
      flag("AXI4 handshake", $sformatf("W withdrawn or changed before WREADY (wvalid %0d)", wvalid
           ));
    end
    if (compare && ar_waiting && (!arvalid || araddr != held_araddr)) begin
      flag("AXI4 handshake", $sformatf(
           "AR withdrawn or changed before ARREADY (arvalid %0d)", arvalid));
    end
    aw_waiting  = awvalid && !awready;
    w_waiting   = wvalid && !wready;
    ar_waiting  = arvalid && !arready;
    held_awaddr = awaddr;
    held_wdata  = wdata;
    held_wstrb  = wstrb;
    held_araddr = araddr;
  endfunction

  // READIES
  // The readies come from flops. They open in the second cycle after the internal reset. A ready
  // is low from the cycle after its channel is accepted up to the cycle in which the response is
  // taken, and no ready may follow BREADY or RREADY within the cycle. Address and data lines may
  // change in any cycle, so only the valids are compared.
  function automatic void check_readies(input bit first, input bit compare);
    logic [2:0] readies;
    logic [2:0] valids;
    logic [2:0] rising;
    bit only_takers;
    readies = {awready, wready, arready};
    valids  = {awvalid, wvalid, arvalid};
    if (first && (awready || wready || arready)) begin
      flag("reset", $sformatf(
           "%s arready %0d in the first cycle after the internal reset", levels(), arready));
    end
    if (bvalid && (awready || wready)) flag("write ready", {"ready high with BVALID, ", levels()});
    if (rvalid && arready) flag("read ready", "ARREADY high with RVALID");

    only_takers = compare && valids == last_valids && {bready, rready} != last_takers;
    rising = readies & ~last_readies;
    if (only_takers && (rising[2:1] != 2'b00 && !write_taken_last || rising[0] && !read_taken_last))
    begin
      flag("combinational ready", $sformatf(
           "ready rose with BREADY %0d to %0d and RREADY %0d to %0d alone, %s arready %0d",
           last_takers[1],
           bready,
           last_takers[0],
           rready,
           levels(),
           arready
           ));
    end

    if (!first && !aw_alone && !w_alone && !write_owed && (!awready || !wready)) begin
      flag("write ready", {"idle write side not ready, ", levels()});
    end else if (write_owed && (awready || wready)) begin
      flag("write ready", $sformatf(
           "ready high before the response of the write accepted at cycle %0d is taken, %s",
           write_at,
           levels()
           ));
    end else if (aw_alone && (awready || !wready)) begin
      flag("split write", $sformatf("AW taken alone at cycle %0d, then %s", alone_at, levels()));
    end else if (w_alone && (!awready || wready)) begin
      flag("split write", $sformatf("W taken alone at cycle %0d, then %s", alone_at, levels()));
    end
    if (!first && !read_owed && !arready) begin
      flag("read ready", $sformatf("idle read side not ready (arvalid %0d)", arvalid));
    end else if (read_owed && arready) begin
      flag("read ready", $sformatf(
           "ARREADY high before the response of the read accepted at cycle %0d is taken", read_at));
    end
    last_readies = readies;
    last_valids  = valids;
    last_takers  = {bready, rready};
  endfunction

  // WRITE CHANNELS
  // The response is valid from two cycles after acceptance and held until BREADY.
  function automatic void check_write();
    bit taken, aw_taken, w_taken;

    if (write_owed && edge_index >= write_at + 2) begin
      if (!bvalid) begin
        flag("write response", (edge_index == write_at + 2) ? $sformatf(
             "BVALID low two cycles after the write was accepted at cycle %0d", write_at
             ) : $sformatf("BVALID dropped before BREADY, write accepted at cycle %0d", write_at));
      end
      if (!legal_response(bresp)) flag("write response", $sformatf("BRESP %0d", bresp));
      if (edge_index > write_at + 2 && bresp != held_bresp) begin
        flag("write response", $sformatf(
             "BRESP changed from %0d to %0d before BREADY", held_bresp, bresp));
      end
      held_bresp = bresp;
    end else if (bvalid) begin
      flag("write response", write_owed ? $sformatf(
           "BVALID one cycle after the write was accepted at cycle %0d", write_at
           ) : "BVALID without a write accepted two cycles before");
    end
    taken = write_owed && edge_index >= write_at + 2 && bready;
    if (write_owed && edge_index == write_at + 2 && !bready) held_writes++;

    aw_taken = awvalid && awready;
    w_taken  = wvalid && wready;
    if ((aw_taken || w_taken) && write_taken_last) taken_after_response++;
    if (taken) write_owed = 1'b0;
    write_taken_last = taken;
    if ((aw_taken || aw_alone) && (w_taken || w_alone)) begin
      if (aw_alone) begin
        aw_first_writes++;
        if (edge_index - alone_at > widest_split) widest_split = edge_index - alone_at;
      end else if (w_alone) begin
        w_first_writes++;
        if (edge_index - alone_at > widest_split) widest_split = edge_index - alone_at;
      end else begin
        joint_writes++;
      end
      aw_alone   = 1'b0;
      w_alone    = 1'b0;
      write_owed = 1'b1;
      write_at   = edge_index;
    end else if (aw_taken || w_taken) begin
      aw_alone = aw_taken;
      w_alone  = w_taken;
      alone_at = edge_index;
    end
  endfunction

  // READ CHANNELS
  // The read side never waits for the write side.
  function automatic void check_read();
    bit taken;

    if (read_owed && edge_index >= read_at + 2) begin
      if (!rvalid) begin
        flag("read response", (edge_index == read_at + 2) ? $sformatf(
             "RVALID low two cycles after the read was accepted at cycle %0d", read_at) : $sformatf(
             "RVALID dropped before RREADY, read accepted at cycle %0d", read_at));
      end
      if (!legal_response(rresp)) flag("read response", $sformatf("RRESP %0d", rresp));
      if (edge_index > read_at + 2 && (rresp != held_rresp || rdata != held_rdata)) begin
        flag("read response", $sformatf(
             "RDATA 0x%08h RRESP %0d changed to 0x%08h %0d before RREADY",
             held_rdata,
             held_rresp,
             rdata,
             rresp
             ));
      end
      held_rresp = rresp;
      held_rdata = rdata;
    end else if (rvalid) begin
      flag("read response", read_owed ? $sformatf(
           "RVALID one cycle after the read was accepted at cycle %0d", read_at
           ) : "RVALID without a read accepted two cycles before");
    end
    taken = read_owed && edge_index >= read_at + 2 && rready;
    if (read_owed && edge_index == read_at + 2 && !rready) held_reads++;

    if (arvalid && arready && read_taken_last) taken_after_response++;
    if (taken) read_owed = 1'b0;
    read_taken_last = taken;
    if (arvalid && arready) begin
      read_owed = 1'b1;
      read_at   = edge_index;
      reads++;
    end
  endfunction

  // SAMPLING
  // Edge 0 may still show the random initial state, so it is not checked.
  always @(posedge clk) begin
    if (!rst_n || !rst_n_last || !rst_n_before) begin
      if (edge_index > 0) check_reset();
      was_reset = 1'b1;
    end else begin
      check_master(!was_reset);
      check_readies(was_reset, !was_reset && !opening);
      check_write();
      check_read();
      checked_edges++;
      opening   = was_reset;
      was_reset = 1'b0;
    end
    rst_n_before <= rst_n_last;
    rst_n_last   <= rst_n;
    edge_index   <= edge_index + 1;
  end

  // END OF TEST
  function automatic void finish();
    if (checked_edges == 0) fail("AXI monitor: no edge outside reset was checked");
    $display("AXI monitor: %0d cycles checked, %0d writes with AW and W together, %0d AW first, %s",
             checked_edges, joint_writes, aw_first_writes,
             $sformatf("%0d W first (up to %0d cycles apart)", w_first_writes, widest_split));
    $display("AXI monitor: %0d reads, %0d write and %0d read responses held, %0d %s", reads,
             held_writes, held_reads, taken_after_response,
             "channels taken in the cycle after a response was taken");
    if (reset_edges > 0) begin
      $display("AXI monitor: %0d reset cycles, %0d writes cut after one channel, %0d %s, %0d %s",
               reset_edges, cut_writes, withdrawn, "responses withdrawn", dropped,
               "accesses dropped before their response");
    end
  endfunction

endmodule
