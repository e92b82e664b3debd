`include "unit_check.svh"

module tb_sweep_chain
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge
) (
    input  logic clk,
    input  logic rst_n,
    input  int   cycle,
    output logic done
);

  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned NumPasses = 4;
  localparam int unsigned MaxEvents = 64;
  localparam int unsigned HaloRows = 8;
  localparam int SeedBudget = 12;  // replay index 0 to label row 0
  localparam int StreamBudget = 3;  // first input row to first output row of the last pass

  // Earliest readback start after a buffered pass's first write: every row read at least one
  // cycle after its write, and the next pass's seam row written before its first row is read.
  function automatic int earliest_read(bit forward, int start, int next);
    int lead;
    int wrote;
    int read;
    lead = 0;
    for (int row = 0; row < NumPhi; row++) begin
      wrote = forward ? (row - start + NumPhi) % NumPhi : (start - row + NumPhi) % NumPhi;
      read  = forward ? (next - row + NumPhi) % NumPhi : (row - next + NumPhi) % NumPhi;
      if (read == NumPhi - 1 && wrote + 1 > lead) lead = wrote + 1;
      if (wrote - read + 1 > lead) lead = wrote - read + 1;
    end
    return lead;
  endfunction

  // ROW TYPES
  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    logic [6:0]              index;
    cct_tower_t [NumEta-1:0] tower;
    cct_tower_t [NumEta-1:0] raw;
  } replay_row_t;

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    cct_label_t [NumEta-1:0] tower;
  } label_row_t;

  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    cct_tower_t [NumEta-1:0]     tower;
    cct_own_label_t [NumEta-1:0] own;
  } delay_row_t;

  typedef cct_label_t [NumEta-1:0] labels_t;
  typedef cct_tower_t [NumEta-1:0] towers_t;

  // VECTORS
  int       num_events;
  int       gap        [MaxEvents];
  cct_tag_t tag        [MaxEvents];
  bit       overflow   [MaxEvents];
  towers_t  image      [MaxEvents] [   NumPhi];
  labels_t  seeds      [MaxEvents] [   NumPhi];
  labels_t  expected   [MaxEvents] [NumPasses] [NumPhi];

  task automatic load(string path);
    int fd;
    int fields[13];
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    count = $fscanf(fd, "%d", num_events);
    if (count != 1 || num_events < 1 || num_events > MaxEvents) begin
      $fatal(1, "bad event count in %s", path);
    end
    for (int ev = 0; ev < num_events; ev++) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d",
          fields[0],
          fields[1],
          fields[2],
          fields[3],
          fields[4],
          fields[5],
          fields[6],
          fields[7],
          fields[8],
          fields[9],
          fields[10],
          fields[11],
          fields[12]
      );
      if (count != 13) $fatal(1, "bad event line %0d in %s", ev, path);
      gap[ev]                    = fields[0];
      tag[ev]                    = '0;
      tag[ev].seq                = seq_t'(fields[1]);
      tag[ev].bcid               = bcid_t'(fields[2]);
      tag[ev].resync             = fields[3][0];
      tag[ev].bank               = fields[4][0];
      tag[ev].settings.seed_thr  = et_t'(fields[5]);
      tag[ev].settings.nbr_thr   = et_t'(fields[6]);
      tag[ev].settings.pu_cut    = et_t'(fields[7]);
      tag[ev].settings.jet_thr   = 16'(fields[8]);
      tag[ev].settings.ht_thr    = 16'(fields[9]);
      tag[ev].settings.bcid_step = bcid_t'(fields[10]);
      tag[ev].settings.orbit_len = bcid_t'(fields[11]);
      overflow[ev]               = fields[12][0];
      for (int r = 0; r < NumPhi; r++) begin
        if ($fscanf(fd, "%h", image[ev][r]) != 1) $fatal(1, "short tower rows in %s", path);
      end
      for (int r = 0; r < NumPhi; r++) begin
        if ($fscanf(fd, "%h", seeds[ev][r]) != 1) $fatal(1, "short seed rows in %s", path);
      end
      for (int p = 0; p < NumPasses; p++) begin
        for (int r = 0; r < NumPhi; r++) begin
          if ($fscanf(fd, "%h", expected[ev][p][r]) != 1) begin
            $fatal(1, "short pass rows in %s", path);
          end
        end
      end
    end
    $fclose(fd);
  endtask

  function automatic string label_text(cct_label_t label);
    return $sformatf("%0d/%0d/%0d", label.mask, label.valid, label.id);
  endfunction

  task automatic compare_labels(string what, int ev, int phi, labels_t got, labels_t want);
    for (int e = 0; e < NumEta; e++) begin
      if (got[e] !== want[e]) begin
        $display("%0d x %0d %s event %0d phi %0d eta %0d: got %s, expected %s (mask/valid/id)",
                 NumPhi, NumEta, what, ev, phi, e, label_text(got[e]), label_text(want[e]));
        `UNIT_FAIL($sformatf("%s mismatch", what));
      end
    end
  endtask

  // CHAIN UNDER TEST
  logic                           replay_valid;
  replay_row_t                    replay_row;
  cct_tag_t                       replay_tag;
  logic                           seed_valid;
  label_row_t                     seed_row;
  cct_tag_t                       seed_tag;
  logic                           delay_valid;
  delay_row_t                     delay_row;
  logic                           flag_valid;
  cct_flag_report_t               flag;
  logic             [NumPasses:0] pass_valid;
  label_row_t       [NumPasses:0] pass_row;
  cct_tag_t         [NumPasses:0] pass_tag;
  label_row_t       [NumPasses:0] pass_seam;

  cct_seed #(
      .Cfg        (Cfg),
      .in_row_t   (replay_row_t),
      .out_row_t  (label_row_t),
      .delay_row_t(delay_row_t)
  ) u_seed (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (replay_valid),
      .in_row_i     (replay_row),
      .in_tag_i     (replay_tag),
      .out_valid_o  (seed_valid),
      .out_row_o    (seed_row),
      .out_tag_o    (seed_tag),
      .delay_valid_o(delay_valid),
      .delay_row_o  (delay_row),
      .flag_valid_o (flag_valid),
      .flag_o       (flag)
  );

  assign pass_valid[0] = seed_valid;
  assign pass_row[0]   = seed_row;
  assign pass_tag[0]   = seed_tag;
  assign pass_seam[0]  = '0;

  for (genvar pass = 0; pass < NumPasses; pass++) begin : g_pass
    cct_sweep #(
        .Cfg      (Cfg),
        .row_t    (label_row_t),
        .Forward  (pass % 2 == 0),
        .BreakRow (sweep_break(pass)),
        .NextBreak(sweep_break(pass + 1)),
        .UseSeam  (pass != 0),
        .Buffered (pass != NumPasses - 1)
    ) u_sweep (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (pass_valid[pass]),
        .in_row_i   (pass_row[pass]),
        .in_tag_i   (pass_tag[pass]),
        .in_seam_i  (pass_seam[pass]),
        .out_valid_o(pass_valid[pass+1]),
        .out_row_o  (pass_row[pass+1]),
        .out_tag_o  (pass_tag[pass+1]),
        .out_seam_o (pass_seam[pass+1])
    );
  end

  // REPLAY STIMULUS
  // Rows 64 to 71, 0 to 71 and 0 to 7. Off the first row the tag and the unsubtracted towers
  // carry noise, because cct_seed must not read them there.
  int start_cycle[MaxEvents];

  function automatic phi_t replay_phi(int index);
    if (index < HaloRows) return phi_t'(index + NumPhi - HaloRows);
    if (index < HaloRows + NumPhi) return phi_t'(index - HaloRows);
    return phi_t'(index - HaloRows - NumPhi);
  endfunction

  initial begin
    string outdir;
    replay_valid = 1'b0;
    replay_row   = '0;
    replay_tag   = '0;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "missing +outdir");
    load($sformatf("%s/chain_%0d.txt", outdir, NumEta));
    @(posedge rst_n);
    repeat (8) @(negedge clk);
    for (int ev = 0; ev < num_events; ev++) begin
      if (ev > 0) begin
        repeat (gap[ev] - ReplayRows) @(negedge clk);
      end
      start_cycle[ev] = cycle;
      for (int i = 0; i < ReplayRows; i++) begin
        replay_valid = 1'b1;
        replay_row.first = i == 0;
        replay_row.last = i == ReplayRows - 1;
        replay_row.index = 7'(i);
        replay_row.phi = replay_phi(i);
        replay_row.tower = image[ev][replay_phi(i)];
        replay_row.raw = towers_t'({
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        });
        replay_tag = i == 0 ? tag[ev] : cct_tag_t'({$urandom, $urandom, $urandom, $urandom});
        @(negedge clk);
      end
      replay_valid = 1'b0;
    end
  end

  // SEED CHECKS
  int seed_event = 0;
  int seed_phi = 0;
  int seed_worst = -1000;
  int flag_count[MaxEvents];

  initial begin
    for (int ev = 0; ev < MaxEvents; ev++) flag_count[ev] = 0;
  end

  always @(posedge clk) begin
    if (rst_n && flag_valid) begin
      int ev;
      ev = seed_phi == 0 ? seed_event - 1 : seed_event;
      if (seed_valid && seed_phi == NumPhi - 1) ev = seed_event;
      if (ev < 0 || flag.slot !== tag[ev].seq[SlotIndexWidth-1:0] || flag.flags !== cct_flags_t
'{seed_overflow: 1'b1, default: '0}
          ) begin
        $display("%0d x %0d flag report %p after event %0d", NumPhi, NumEta, flag, ev);
        `UNIT_FAIL("bad seed flag report");
      end
      flag_count[ev]++;
    end
    if (rst_n && seed_valid) begin
      if (seed_event >= num_events) `UNIT_FAIL("label row beyond the last event");
      if (seed_row.phi !== phi_t'(seed_phi) || seed_row.first !== (seed_phi == 0) ||
          seed_row.last !== (seed_phi == NumPhi - 1)) begin
        $display("%0d x %0d seed event %0d: row %0d came as phi %0d first %0d last %0d", NumPhi,
                 NumEta, seed_event, seed_phi, seed_row.phi, seed_row.first, seed_row.last);
        `UNIT_FAIL("label row order");
      end
      if (cycle - start_cycle[seed_event] - seed_phi > seed_worst) begin
        seed_worst = cycle - start_cycle[seed_event] - seed_phi;
      end
      if (cycle - start_cycle[seed_event] - seed_phi > SeedBudget) begin
        `UNIT_FAIL($sformatf(
                   "label row %0d of event %0d late by %0d cycles",
                   seed_phi,
                   seed_event,
                   cycle - start_cycle[seed_event] - seed_phi - SeedBudget
                   ));
      end
      if (seed_phi == 0 && seed_tag !== tag[seed_event]) begin
        `UNIT_FAIL($sformatf("seed tag of event %0d", seed_event));
      end
      compare_labels("seed", seed_event, seed_phi, seed_row.tower, seeds[seed_event][seed_phi]);
      if (!delay_valid || delay_row.phi !== seed_row.phi || delay_row.first !== seed_row.first ||
          delay_row.last !== seed_row.last ||
          delay_row.tower !== image[seed_event][seed_phi]) begin
        `UNIT_FAIL($sformatf("delay row %0d of event %0d", seed_phi, seed_event));
      end
      for (int e = 0; e < NumEta; e++) begin
        if (delay_row.own[e].valid !== seeds[seed_event][seed_phi][e].valid ||
            delay_row.own[e].id !== seeds[seed_event][seed_phi][e].id) begin
          `UNIT_FAIL($sformatf("own label at phi %0d eta %0d of event %0d", seed_phi, e, seed_event
                     ));
        end
      end
      if (seed_phi == NumPhi - 1) begin
        seed_phi = 0;
        seed_event++;
      end else begin
        seed_phi++;
      end
    end else if (rst_n && delay_valid) begin
      `UNIT_FAIL("delay row without a label row");
    end
  end

  // PASS CHECKS
  // Every pass output is compared with the model's output of the same pass, so a fault is
  // reported at the first pass that shows it.
  int pass_done [NumPasses];
  int pass_worst[NumPasses];

  for (genvar pass = 1; pass <= NumPasses; pass++) begin : g_check
    localparam bit Forward = pass % 2 == 1;
    localparam bit Buffered = pass != NumPasses;
    localparam bit Ascending = Forward ^ Buffered;
    localparam int unsigned FirstRow = Buffered ? sweep_break(pass) : sweep_break(pass - 1);
    localparam int unsigned SeamRow = Ascending ? (FirstRow + NumPhi - 1) % NumPhi :
        (FirstRow + 1) % NumPhi;
    localparam int Budget = Buffered ? earliest_read(
        Forward, sweep_break(pass - 1), sweep_break(pass)
    ) + StreamBudget : StreamBudget;
    int in_first[MaxEvents];
    int in_event = 0;
    int out_event = 0;
    int out_count = 0;

    always @(posedge clk) begin
      if (rst_n && pass_valid[pass-1] && pass_row[pass-1].first) begin
        in_first[in_event] = cycle;
        in_event++;
      end
      if (rst_n && pass_valid[pass]) begin
        int phi;
        int ev;
        ev = out_event;
        phi = Ascending ? (FirstRow + out_count) % NumPhi :
            (FirstRow + NumPhi - out_count) % NumPhi;
        if (ev >= num_events) `UNIT_FAIL($sformatf("pass %0d row beyond the last event", pass));
        if (pass_row[pass].phi !== phi_t'(phi) || pass_row[pass].first !== (out_count == 0) ||
            pass_row[pass].last !== (out_count == NumPhi - 1)) begin
          $display("%0d x %0d pass %0d event %0d: row %0d came as phi %0d first %0d last %0d",
                   NumPhi, NumEta, pass, ev, phi, pass_row[pass].phi, pass_row[pass].first,
                   pass_row[pass].last);
          `UNIT_FAIL("pass row order");
        end
        if (out_count == 0) begin
          if (cycle - in_first[ev] > pass_worst[pass-1]) begin
            pass_worst[pass-1] = cycle - in_first[ev];
          end
          if (cycle - in_first[ev] > Budget) begin
            `UNIT_FAIL(
                $sformatf(
                "pass %0d first row of event %0d after %0d cycles", pass, ev, cycle - in_first[ev]
                ));
          end
          if (pass_tag[pass] !== tag[ev])
            `UNIT_FAIL($sformatf("pass %0d tag of event %0d", pass, ev));
          if (Buffered) begin
            compare_labels($sformatf("pass %0d seam", pass), ev, SeamRow, pass_seam[pass].tower,
                           expected[ev][pass-1][SeamRow]);
          end
        end
        compare_labels($sformatf("pass %0d", pass), ev, phi, pass_row[pass].tower,
                       expected[ev][pass-1][phi]);
        if (out_count == NumPhi - 1) begin
          out_count = 0;
          out_event++;
          pass_done[pass-1] = out_event;
        end else begin
          out_count++;
        end
      end
    end
  end

  initial begin
    for (int p = 0; p < NumPasses; p++) begin
      pass_done[p]  = 0;
      pass_worst[p] = 0;
    end
  end

  // COMPLETION
  initial begin
    done = 1'b0;
    wait (num_events > 0 && pass_done[NumPasses-1] == num_events);
    repeat (4) @(posedge clk);
    for (int ev = 0; ev < num_events; ev++) begin
      if (flag_count[ev] != int'(overflow[ev])) begin
        `UNIT_FAIL($sformatf(
                   "event %0d: %0d overflow reports, expected %0d", ev, flag_count[ev], overflow[ev]
                   ));
      end
    end
    for (int p = 0; p < NumPasses; p++) begin
      if (pass_done[p] != num_events)
        `UNIT_FAIL($sformatf("pass %0d finished %0d events", p + 1, pass_done[p]));
    end
    $display("%0d x %0d chain: %0d events, label row r at replay start + %0d + r", NumPhi, NumEta,
             num_events, seed_worst);
    $display("%0d x %0d chain: pass first rows %0d, %0d, %0d, %0d cycles after their inputs",
             NumPhi, NumEta, pass_worst[0], pass_worst[1], pass_worst[2], pass_worst[3]);
    done = 1'b1;
  end

endmodule
