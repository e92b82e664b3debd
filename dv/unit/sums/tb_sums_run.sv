`include "unit_check.svh"

// Drives one build of the energy sums with the generated events and checks every result.
module tb_sums_run
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter string Build = "large"
) (
    input  logic        clk,
    input  logic [31:0] cycle,  // rising edges so far
    output logic        done
);

  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned RowBits = NumEta * $bits(cct_tower_t);
  localparam int unsigned MaxEvents = 256;
  localparam int unsigned HaloRows = (ReplayRows - NumPhi) / 2;
  localparam int unsigned JetsToSums = 4;  // jets to sums, cycles at most
  localparam int unsigned ReplayToSums = ReplayRows + 32;  // replay start to sums, cycles at most
  localparam int unsigned Drain = 700;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    logic [6:0]              index;
    cct_tower_t [NumEta-1:0] tower;
    cct_tower_t [NumEta-1:0] raw;
  } replay_row_t;

  // EVENTS FROM THE MODEL
  int                           count;
  int                           reset_at;
  int                           reset_cycles;
  string                        group        [MaxEvents];
  int                           start        [MaxEvents];
  int                           jets_at      [MaxEvents];
  bit                           expected     [MaxEvents];
  bit                           after_reset  [MaxEvents];
  cct_tag_t                     tag          [MaxEvents];
  cct_sums_t                    sums         [MaxEvents];
  logic           [RowBits-1:0] rows         [MaxEvents] [NumPhi];
  cct_jet_entry_t [NumJets-1:0] jets         [MaxEvents];

  initial begin
    string outdir;
    string path;
    string line;
    string name;
    int fd;
    int ne;
    int seq;
    int threshold;
    int bcid;
    int expect_flag;
    int reset_flag;
    int ht;
    int met;
    int angle;
    int phi;
    int row_count;
    int jet_count;
    int full;
    int valid;
    int sat;
    int jet_phi;
    int jet_eta;
    int et;
    logic [RowBits-1:0] row;

    count = 0;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "%s: +outdir= not given", Build);
    end
    path = {outdir, "/sums_", Build, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "%s: cannot open %s", Build, path);
    end
    row_count = NumPhi;
    jet_count = NumJets;
    while ($fgets(
        line, fd
    ) > 0) begin
      case (line[0])
        "N": begin
          if ($sscanf(
                  line, "N %d %d %d %d", ne, row_count, reset_at, reset_cycles
              ) != 4 || ne != int'(NumEta)) begin
            $fatal(1, "%s: bad build line: %s", Build, line);
          end
          row_count = NumPhi;
        end
        "E": begin
          if (row_count != int'(NumPhi) || jet_count != int'(NumJets)) begin
            $fatal(1, "%s: event %0d incomplete", Build, count - 1);
          end
          if (count == MaxEvents || $sscanf(
                  line,
                  "E %s %d %d %d %d %d %d %d %d %d %d",
                  name,
                  seq,
                  start[count],
                  jets_at[count],
                  threshold,
                  bcid,
                  expect_flag,
                  reset_flag,
                  ht,
                  met,
                  angle
              ) != 11) begin
            $fatal(1, "%s: bad event line: %s", Build, line);
          end
          group[count]               = name;
          expected[count]            = expect_flag != 0;
          after_reset[count]         = reset_flag != 0;
          tag[count]                 = '0;
          tag[count].seq             = seq_t'(seq);
          tag[count].bcid            = bcid_t'(bcid);
          tag[count].bank            = seq[0];
          tag[count].settings        = SettingsReset;
          tag[count].settings.ht_thr = 16'(threshold);
          sums[count]                = '{met_angle: 10'(angle), met: 16'(met), ht: 16'(ht)};
          jets[count]                = '0;
          row_count                  = 0;
          jet_count                  = 0;
          count++;
        end
        "R": begin
          if ($sscanf(line, "R %d %h", phi, row) != 2 || phi != row_count) begin
            $fatal(1, "%s: bad row line: %s", Build, line);
          end
          rows[count-1][row_count] = row;
          row_count++;
        end
        "J": begin
          if ($sscanf(
                  line, "J %d %d %d %d %d %d", full, valid, sat, jet_phi, jet_eta, et
              ) != 6 || jet_count == int'(NumJets)) begin
            $fatal(1, "%s: bad jet line: %s", Build, line);
          end
          jets[count-1][jet_count].full_et   = JetSumWidth'(full);
          jets[count-1][jet_count].obj.valid = valid[0];
          jets[count-1][jet_count].obj.sat   = sat[0];
          jets[count-1][jet_count].obj.phi   = phi_t'(jet_phi);
          jets[count-1][jet_count].obj.eta   = eta_t'(jet_eta);
          jets[count-1][jet_count].obj.et    = 16'(et);
          jet_count++;
        end
        default: begin
          $fatal(1, "%s: unknown line: %s", Build, line);
        end
      endcase
    end
    $fclose(fd);
    if (count == 0 || row_count != int'(NumPhi) || jet_count != int'(NumJets)) begin
      $fatal(1, "%s: no events or last event incomplete", Build);
    end
    $display("%s: %0d events, reset at cycle %0d", Build, count, reset_at);
  end

  // DEVICE
  // The reset is driven here because each build is reset at its own cycle.
  /* verilator lint_off SYNCASYNCNET */
  logic                         rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                         in_valid;
  replay_row_t                  in_row;
  cct_tag_t                     in_tag;
  logic                         jets_valid;
  cct_jet_entry_t [NumJets-1:0] jets_in;
  cct_tag_t                     jets_tag;
  logic                         sums_valid;
  cct_sums_t                    sums_out;
  cct_tag_t                     sums_tag;

  cct_sums #(
      .Cfg     (Cfg),
      .in_row_t(replay_row_t)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (in_valid),
      .in_row_i    (in_row),
      .in_tag_i    (in_tag),
      .jets_valid_i(jets_valid),
      .jets_i      (jets_in),
      .jets_tag_i  (jets_tag),
      .sums_valid_o(sums_valid),
      .sums_o      (sums_out),
      .sums_tag_o  (sums_tag)
  );

  // STIMULUS
  // Inputs change on the falling edge, ahead of the rising edge that takes cycle c + 1.
  function automatic logic [RowBits-1:0] random_row();
    logic [RowBits-1:0] row;
    for (int b = 0; b < int'(RowBits); b += 32) begin
      row = (row << 32) | RowBits'($urandom);
    end
    return row;
  endfunction

  int replay_event;
  int jets_event;

  initial begin
    rst_n        = 1'b0;
    in_valid     = 1'b0;
    in_row       = '0;
    in_tag       = '0;
    jets_valid   = 1'b0;
    jets_in      = '0;
    jets_tag     = '0;
    replay_event = 0;
    jets_event   = 0;
  end

  always @(negedge clk) begin
    int c;
    int offset;
    int row_phi;
    c          = int'(cycle);

    rst_n      = !(c < 4 || (c >= reset_at && c < reset_at + reset_cycles));

    // Random values where nothing may be read
    in_valid   = 1'b0;
    in_row     = '0;
    in_row.raw = random_row();
    in_tag     = '0;
    in_tag.seq = seq_t'($urandom);
    while (replay_event < count && (start[replay_event] + int'(ReplayRows) <= c ||
                                    (!after_reset[replay_event] && c >= reset_at))) begin
      replay_event++;
    end
    if (replay_event < count && start[replay_event] <= c) begin
      offset       = c - start[replay_event];
      row_phi      = (offset + int'(NumPhi) - int'(HaloRows)) % int'(NumPhi);
      in_valid     = 1'b1;
      in_row.first = offset == 0;
      in_row.last  = offset == int'(ReplayRows) - 1;
      in_row.phi   = phi_t'(row_phi);
      in_row.index = 7'(offset);
      in_row.tower = rows[replay_event][row_phi];
      if (offset == 0) begin
        in_tag = tag[replay_event];
      end
    end

    jets_valid = 1'b0;
    jets_in    = '0;
    jets_tag   = '0;
    while (jets_event < count && (!expected[jets_event] || jets_at[jets_event] < c)) begin
      jets_event++;
    end
    if (jets_event < count && jets_at[jets_event] == c && expected[jets_event]) begin
      jets_valid = 1'b1;
      jets_in    = jets[jets_event];
      jets_tag   = tag[jets_event];
    end
  end

  // CHECKS
  int next_out;
  int checked;

  initial begin
    next_out = 0;
    checked  = 0;
    done     = 1'b0;
  end

  always @(posedge clk) begin
    int c;
    int deadline;
    c = int'(cycle);
    while (next_out < count && !expected[next_out]) begin
      next_out++;
    end
    if (rst_n && sums_valid) begin
      if (next_out >= count) begin
        `UNIT_FAIL($sformatf(
                   "%s: cycle %0d: sums of event %0d with none expected", Build, c, sums_tag.seq));
      end else begin
        deadline = jets_at[next_out] + int'(JetsToSums);
        if (start[next_out] + int'(ReplayToSums) > deadline) begin
          deadline = start[next_out] + int'(ReplayToSums);
        end
        if (sums_tag != tag[next_out] || sums_out != sums[next_out]) begin
          `UNIT_FAIL($sformatf(
                     "%s: event %0d (%s): sums ht %0d met %0d angle %0d seq %0d, expected ht %0d met %0d angle %0d seq %0d",
                     Build,
                     next_out,
                     group[next_out],
                     sums_out.ht,
                     sums_out.met,
                     sums_out.met_angle,
                     sums_tag.seq,
                     sums[next_out].ht,
                     sums[next_out].met,
                     sums[next_out].met_angle,
                     tag[next_out].seq
                     ));
        end
        if (c > deadline) begin
          `UNIT_FAIL($sformatf(
                     "%s: event %0d: sums at cycle %0d, due by %0d", Build, next_out, c, deadline));
        end
        checked++;
        next_out++;
      end
    end
    if (next_out < count && expected[next_out] && c > jets_at[next_out] + int'(Drain)) begin
      `UNIT_FAIL($sformatf("%s: event %0d: no sums", Build, next_out));
    end
    if (!done && next_out >= count && c > start[count-1] + int'(Drain)) begin
      $display("%s: %0d events checked", Build, checked);
      done <= 1'b1;
    end
  end

endmodule
