`include "unit_check.svh"

// Drives one build of the queue with the model's events and checks its readout and flags.
module tb_queue_run
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter string Build = "large",
    parameter int unsigned FirstStart = 20
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] cycle,  // rising edges so far
    output logic        done
);

  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned RowBits = NumEta * $bits(cct_label_t);
  localparam int unsigned MaxEvents = 128;
  localparam logic [15:0] SeqBase = 16'hfffa;  // the event number wraps during the run
  localparam int unsigned ReadoutDelay = QueueDeadline + 1;  // first readout row after first input row
  localparam int unsigned FlagDelay = ReadoutDelay + ReadoutRows + 1;
  localparam int unsigned Engines = 2;

  function automatic int presented_row(int cycle);
    return (int'(BreakRow4) - cycle + int'(NumPhi)) % int'(NumPhi);
  endfunction

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    cct_label_t [NumEta-1:0] tower;
  } label_row_t;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    logic [6:0]              index;
    cct_label_t [NumEta-1:0] tower;
  } final_row_t;

  // EVENTS FROM THE MODEL
  int count;
  string name[MaxEvents];
  int start[MaxEvents];
  bit unconverged[MaxEvents];
  int pops[MaxEvents];
  int left[MaxEvents][3];  // FIFO, side and staging rows after the window
  cct_tag_t tag[MaxEvents];
  logic [RowBits-1:0] rows_in[MaxEvents][NumPhi];  // presentation order
  logic [RowBits-1:0] rows_out[MaxEvents][NumPhi];  // by phi

  initial begin
    string outdir;
    string path;
    string line;
    string event_name;
    int    fd;
    int    ne;
    int    total;
    int    gap;
    int    flag;
    int    pop_count;
    bcid_t bcid;
    int    fifo_left;
    int    side_left;
    int    stage_left;
    int    phi;
    int    in_rows;
    int    out_rows;
    logic [RowBits-1:0] row;

    count = 0;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "%s: +outdir= not given", Build);
    end
    path = {outdir, "/queue_", Build, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "%s: cannot open %s", Build, path);
    end

    in_rows  = 0;
    out_rows = 0;
    total    = -1;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      case (line[0])
        "N": begin
          if ($sscanf(line, "N %d %d", ne, total) != 2 || ne != int'(NumEta)) begin
            $fatal(1, "%s: bad build line: %s", Build, line);
          end
        end
        "E": begin
          if (count > 0 && (in_rows != NumPhi || out_rows != NumPhi)) begin
            $fatal(1, "%s: event %s incomplete", Build, name[count-1]);
          end
          if (count == MaxEvents || $sscanf(
                  line,
                  "E %s %d %d %d %d %d %d %d",
                  event_name,
                  gap,
                  flag,
                  pop_count,
                  bcid,
                  fifo_left,
                  side_left,
                  stage_left
              ) != 8) begin
            $fatal(1, "%s: bad event line: %s", Build, line);
          end
          name[count]         = event_name;
          start[count]        = (count == 0) ? int'(FirstStart) : start[count-1] + gap;
          unconverged[count]  = flag != 0;
          pops[count]         = pop_count;
          left[count][0]      = fifo_left;
          left[count][1]      = side_left;
          left[count][2]      = stage_left;
          tag[count]          = '0;
          tag[count].seq      = SeqBase + 16'(count);
          tag[count].bcid     = bcid;
          tag[count].bank     = count[0];
          tag[count].settings = SettingsReset;
          in_rows             = 0;
          out_rows            = 0;
          count++;
        end
        "I": begin
          if ($sscanf(line, "I %d %h", phi, row) != 2 || phi != presented_row(in_rows)) begin
            $fatal(1, "%s: bad input row: %s", Build, line);
          end
          rows_in[count-1][in_rows] = row;
          in_rows++;
        end
        "O": begin
          if ($sscanf(line, "O %d %h", phi, row) != 2 || phi != out_rows) begin
            $fatal(1, "%s: bad final row: %s", Build, line);
          end
          rows_out[count-1][out_rows] = row;
          out_rows++;
        end
        default: $fatal(1, "%s: unknown record: %s", Build, line);
      endcase
    end
    $fclose(fd);
    if (count == 0 || count != total || in_rows != NumPhi || out_rows != NumPhi) begin
      $fatal(1, "%s: vector file incomplete (%0d of %0d events)", Build, count, total);
    end
    $display("%s: %0d events loaded from %s", Build, count, path);
  end

  // DUT
  logic             in_valid;
  label_row_t       in_row;
  cct_tag_t         in_tag;
  logic             out_valid;
  final_row_t       out_row;
  cct_tag_t         out_tag;
  logic             flag_valid;
  cct_flag_report_t flag;

  cct_queue #(
      .Cfg      (Cfg),
      .in_row_t (label_row_t),
      .out_row_t(final_row_t)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (in_valid),
      .in_row_i    (in_row),
      .in_tag_i    (in_tag),
      .out_valid_o (out_valid),
      .out_row_o   (out_row),
      .out_tag_o   (out_tag),
      .flag_valid_o(flag_valid),
      .flag_o      (flag)
  );

  // DRIVER
  // Inputs for cycle n + 1 are set at edge n.
  int drive_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drive_event <= 0;
      in_valid    <= 1'b0;
      in_row      <= '0;
      in_tag      <= '0;
    end else begin
      int k;
      in_valid <= 1'b0;
      if (drive_event < count) begin
        k = int'(cycle) + 1 - start[drive_event];
        if (k >= 0 && k < int'(NumPhi)) begin
          in_valid     <= 1'b1;
          in_row.first <= k == 0;
          in_row.last  <= k == int'(NumPhi) - 1;
          in_row.phi   <= phi_t'(presented_row(k));
          in_row.tower <= rows_in[drive_event][k];
          in_tag       <= tag[drive_event];
          if (k == int'(NumPhi) - 1) begin
            drive_event <= drive_event + 1;
          end
        end else begin
          in_row <= label_row_t'({
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom()
          });
          in_tag <= cct_tag_t'({$urandom(), $urandom(), $urandom(), $urandom()});
        end
      end
    end
  end

  // ENGINE PROBES
  logic [Engines-1:0] close;
  int                 close_engine;
  int                 close_pops;
  int                 close_left   [      3];
  int                 engine_pops  [Engines];
  int                 engine_left  [Engines] [3];

  for (genvar en = 0; en < Engines; en++) begin : g_probe
    assign close[en] = u_dut.g_engine[en].u_engine.close;
    always_comb begin
      engine_pops[en] = int'(u_dut.g_engine[en].u_engine.pops_q);
      engine_left[en][0] = int'(u_dut.g_engine[en].u_engine.fifo_count) +
          int'(u_dut.g_engine[en].u_engine.fifo_wr_count);
      engine_left[en][1] = int'(u_dut.g_engine[en].u_engine.side_count) +
          int'(u_dut.g_engine[en].u_engine.side_wr_count);
      engine_left[en][2] = $countones(u_dut.g_engine[en].u_engine.u_stage.live_q);
    end
  end

  always_comb begin
    close_engine = close[1] ? 1 : 0;
    close_pops   = engine_pops[close_engine];
    for (int k = 0; k < 3; k++) begin
      close_left[k] = engine_left[close_engine][k];
    end
  end

  // CHECKER
  int read_event;
  int read_index;
  int read_first;
  int flag_event;
  int close_event;

  task automatic fail(string what);
    `UNIT_FAIL($sformatf(
               "%s: case %s (event %0d): %s",
               Build,
               name[read_event<count?read_event : count-1],
               read_event,
               what));
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_event  <= 0;
      read_index  <= 0;
      read_first  <= 0;
      flag_event  <= 0;
      close_event <= 0;
    end else begin
      // Final-label rows
      if (out_valid) begin
        int phi;
        int delay;
        final_row_t expected;
        if (read_event >= count) begin
          fail("readout row without an event");
        end
        delay = int'(cycle) - start[read_event];
        if (read_index == 0) begin
          if (delay != int'(ReadoutDelay)) begin
            fail($sformatf("readout starts at window cycle %0d", delay));
          end
          read_first <= int'(cycle);
          if (out_tag !== tag[read_event]) begin
            fail($sformatf("readout tag %h, expected %h", out_tag, tag[read_event]));
          end
        end else if (int'(cycle) != read_first + read_index) begin
          fail($sformatf("readout row %0d not in consecutive cycles", read_index));
        end
        phi = (int'(NumPhi) - 4 + read_index) % int'(NumPhi);
        expected.first = read_index == 0;
        expected.last = read_index == int'(ReadoutRows) - 1;
        expected.phi = phi_t'(phi);
        expected.index = 7'(read_index);
        expected.tower = rows_out[read_event][phi];
        if (out_row !== expected) begin
          for (int e = 0; e < int'(NumEta); e++) begin
            if (out_row.tower[e] !== expected.tower[e]) begin
              $display(
                  "%s:   phi %0d eta %0d: got mask %b label %b/%0d, expected mask %b label %b/%0d",
                  Build, phi, e, out_row.tower[e].mask, out_row.tower[e].valid, out_row.tower[e].id,
                  expected.tower[e].mask, expected.tower[e].valid, expected.tower[e].id);
            end
          end
          fail($sformatf(
               "readout row %0d: got first %b last %b phi %0d index %0d",
               read_index,
               out_row.first,
               out_row.last,
               out_row.phi,
               out_row.index
               ));
        end
        if (read_index == int'(ReadoutRows) - 1) begin
          read_index <= 0;
          read_event <= read_event + 1;
        end else begin
          read_index <= read_index + 1;
        end
      end else if (read_index != 0) begin
        fail($sformatf("readout stopped after %0d rows", read_index));
      end

      // Unconverged flag
      if (flag_valid) begin
        int delay;
        if (flag_event >= count) begin
          fail("flag report without an event");
        end
        delay = int'(cycle) - start[flag_event];
        if (delay != int'(FlagDelay)) begin
          fail($sformatf("flag of %s at window cycle %0d", name[flag_event], delay));
        end
        if (flag.slot != tag[flag_event].seq[SlotIndexWidth-1:0] ||
            flag.flags.unconverged != unconverged[flag_event] ||
            flag.flags.lane_fail != '0 || flag.flags.seed_overflow || flag.flags.far_drop ||
            flag.flags.sat) begin
          fail($sformatf(
               "flag of %s: slot %0d unconverged %b, expected slot %0d unconverged %b",
               name[flag_event],
               flag.slot,
               flag.flags.unconverged,
               tag[flag_event].seq[SlotIndexWidth-1:0],
               unconverged[flag_event]
               ));
        end
        flag_event <= flag_event + 1;
      end

      // Pops and buffer occupancy at the window close, read inside the engine
      if (close != '0) begin
        if (close_event >= count) begin
          fail("window close without an event");
        end
        if (close_pops != pops[close_event] || close_left[0] != left[close_event][0] ||
            close_left[1] != left[close_event][1] || close_left[2] != left[close_event][2]) begin
          fail($sformatf(
               "%s: %0d pops, %0d/%0d/%0d left in FIFO/side/staging, model %0d pops, %0d/%0d/%0d",
               name[close_event],
               close_pops,
               close_left[0],
               close_left[1],
               close_left[2],
               pops[close_event],
               left[close_event][0],
               left[close_event][1],
               left[close_event][2]
               ));
        end
        if (close_engine != close_event % int'(Engines)) begin
          fail($sformatf("%s closed on engine %0d", name[close_event], close_engine));
        end
        close_event <= close_event + 1;
      end
    end
  end

  assign done = count > 0 && read_event == count && flag_event == count && close_event == count;

  final begin
    if (!done) begin
      $display("%s: %0d of %0d events read out, %0d flagged", Build, read_event, count, flag_event);
    end
  end

endmodule
