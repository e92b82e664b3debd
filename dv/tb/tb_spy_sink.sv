module tb_spy_sink
  import tb_pkg::*;
(
    input  logic          clk,
    input  longint        cycle,
    input  logic          check_enable,
    input  logic   [63:0] tdata,
    input  logic          tvalid,
    output logic          tready,
    input  logic          tlast
);

  longint ready_cycles = 0;

  initial begin
    $display("spy readout not built in this release, spy_tvalid_o, spy_tlast_o and %s",
             "spy_tdata_o must stay zero");
  end

  // TREADY is random so that a spy beat would be taken if one ever appeared.
  always @(posedge clk) begin
    if (check_enable) begin
      if (tvalid || tlast || tdata != 0) begin
        fail($sformatf(
             "spy output active at cycle %0d (tvalid %0d tlast %0d tdata %016h)",
             cycle,
             tvalid,
             tlast,
             tdata
             ));
      end
      if (tready) ready_cycles++;
    end
    tready <= 1'($urandom());
  end

  function automatic void finish();
    $display("spy readout: no beat in %0d cycles, TREADY high in %0d of them", cycle, ready_cycles);
  endfunction

endmodule
