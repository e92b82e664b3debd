module tb_axil_master
  import tb_pkg::*;
(
    input  logic          clk,
    input  longint        cycle,
    input  logic          check_enable,
    input  logic          stim_ready,
    output logic   [15:0] awaddr,
    output logic          awvalid,
    input  logic          awready,
    output logic   [31:0] wdata,
    output logic   [ 3:0] wstrb,
    output logic          wvalid,
    input  logic          wready,
    input  logic   [ 1:0] bresp,
    input  logic          bvalid,
    output logic          bready,
    output logic   [15:0] araddr,
    output logic          arvalid,
    input  logic          arready,
    input  logic   [31:0] rdata,
    input  logic   [ 1:0] rresp,
    input  logic          rvalid,
    output logic          rready
);

  typedef struct packed {
    longint      at;
    bit          is_write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          check_data;
    logic [1:0]  resp;
    int          line;
  } access_t;

  access_t writes[$];
  access_t reads[$];
  access_t write_waiting[$];
  access_t read_waiting[$];
  access_t write_shown;
  access_t read_shown;
  longint writes_done = 0;
  longint reads_done = 0;

  // LOADING
  function automatic void add_write(input longint at, input logic [15:0] addr,
                                    input logic [31:0] data, input logic [3:0] strb,
                                    input logic [1:0] resp, input int line);
    if (writes.size() > 0 && writes[$].at == at) begin
      fail($sformatf("stim line %0d: second write presented at cycle %0d", line, at));
    end
    writes.push_back('{at: at, is_write: 1'b1, addr: addr, data: data, strb: strb,
                     check_data: 1'b1, resp: resp, line: line});
  endfunction

  function automatic void add_read(input longint at, input logic [15:0] addr,
                                   input logic [31:0] data, input bit check_data,
                                   input logic [1:0] resp, input int line);
    if (reads.size() > 0 && reads[$].at == at) begin
      fail($sformatf("stim line %0d: second read presented at cycle %0d", line, at));
    end
    reads.push_back('{at: at, is_write: 1'b0, addr: addr, data: data, strb: 4'h0,
                    check_data: check_data, resp: resp, line: line});
  endfunction

  // REPORTING
  function automatic string describe(input access_t access);
    string name;
    name = register_name(access.addr);
    if (access.is_write) begin
      return $sformatf(
          "AXI write %s (0x%04h) data 0x%08h strobe %h at cycle %0d, stim line %0d",
          name,
          access.addr,
          access.data,
          access.strb,
          access.at,
          access.line
      );
    end
    return $sformatf(
        "AXI read %s (0x%04h) at cycle %0d, stim line %0d",
        name,
        access.addr,
        access.at,
        access.line
    );
  endfunction

  function automatic string response_name(input logic [1:0] resp);
    case (resp)
      2'd0: return "OKAY";
      2'd1: return "EXOKAY";
      2'd2: return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  function automatic void check_response(input access_t access, input logic [1:0] resp,
                                         input logic [31:0] data);
    string text;
    text = describe(access);
    if (resp != access.resp) begin
      fail({text, " answered ", response_name(resp), ", expected ", response_name(access.resp)});
    end
    if (!access.is_write && access.check_data && data != access.data) begin
      fail({text, $sformatf(" returned 0x%08h, expected 0x%08h", data, access.data)});
    end
  endfunction

  // DRIVER
  // Address and data lines carry noise while their valid is low.
  task automatic drive(input longint at);
    if (writes.size() > 0 && writes[0].at < at) fail({describe(writes[0]), " presented too late"});
    if (reads.size() > 0 && reads[0].at < at) fail({describe(reads[0]), " presented too late"});

    if (writes.size() > 0 && writes[0].at == at) begin
      write_shown = writes.pop_front();
      awvalid <= 1'b1;
      wvalid  <= 1'b1;
      awaddr  <= write_shown.addr;
      wdata   <= write_shown.data;
      wstrb   <= write_shown.strb;
    end else begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      awaddr  <= 16'($urandom());
      wdata   <= $urandom();
      wstrb   <= 4'($urandom());
    end

    if (reads.size() > 0 && reads[0].at == at) begin
      read_shown = reads.pop_front();
      arvalid <= 1'b1;
      araddr  <= read_shown.addr;
    end else begin
      arvalid <= 1'b0;
      araddr  <= 16'($urandom());
    end

    bready <= 1'b1;
    rready <= 1'b1;
  endtask

  // CHECKS
  // Every access must be taken in the cycle it is presented and answered in the next one.
  task automatic check();
    if (check_enable) begin
      if (bvalid) begin
        if (write_waiting.size() == 0 || write_waiting[0].at + 1 != cycle) begin
          fail($sformatf("AXI BVALID at cycle %0d without an outstanding write", cycle));
        end
        check_response(write_waiting.pop_front(), bresp, 32'h0);
        writes_done++;
      end else if (write_waiting.size() > 0) begin
        fail({describe(write_waiting[0]), $sformatf(" got no response at cycle %0d", cycle)});
      end

      if (rvalid) begin
        if (read_waiting.size() == 0 || read_waiting[0].at + 1 != cycle) begin
          fail($sformatf("AXI RVALID at cycle %0d without an outstanding read", cycle));
        end
        check_response(read_waiting.pop_front(), rresp, rdata);
        reads_done++;
      end else if (read_waiting.size() > 0) begin
        fail({describe(read_waiting[0]), $sformatf(" got no response at cycle %0d", cycle)});
      end
    end

    if (awvalid) begin
      if (!(awready && wready)) begin
        fail({
             describe(write_shown),
             " not accepted",
             $sformatf(" (awready %0d wready %0d)", awready, wready)
             });
      end
      write_waiting.push_back(write_shown);
    end
    if (arvalid) begin
      if (!arready) fail({describe(read_shown), " not accepted (arready 0)"});
      read_waiting.push_back(read_shown);
    end
  endtask

  initial begin
    wait (stim_ready);
    drive(0);
    forever begin
      @(posedge clk);
      check();
      drive(cycle + 1);
    end
  end

  // END OF TEST
  function automatic void finish();
    int unsent;
    int unanswered;
    unsent = writes.size() + reads.size();
    unanswered = write_waiting.size() + read_waiting.size();
    if (unsent + unanswered != 0) begin
      fail($sformatf(
           "AXI accesses left at the end: %0d not presented, %0d not answered", unsent, unanswered
           ));
    end
    $display("AXI4-Lite: %0d writes and %0d reads checked", writes_done, reads_done);
  endfunction

endmodule
