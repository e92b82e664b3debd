`include "unit_check.svh"

module tb_sweep_pass
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter bit Forward = 1'b1,
    parameter int unsigned BreakRow = 0,
    parameter int unsigned NextBreak = 0,
    parameter bit UseSeam = 1'b1,
    parameter bit Buffered = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    input  int   cycle,
    output logic done
);

  localparam int unsigned NumEta = Cfg.num_eta;
  localparam int unsigned MaxEvents = 32;
  // Earliest readback start after the first write: every row read at least one cycle after its
  // write, and the next pass's seam row written before its first row is read.
  function automatic int earliest_read();
    int lead;
    int wrote;
    int read;
    lead = 0;
    for (int row = 0; row < NumPhi; row++) begin
      wrote = Forward ? (row - int'(BreakRow) + NumPhi) % NumPhi :
          (int'(BreakRow) - row + NumPhi) % NumPhi;
      read = Forward ? (int'(NextBreak) - row + NumPhi) % NumPhi :
          (row - int'(NextBreak) + NumPhi) % NumPhi;
      if (read == NumPhi - 1 && wrote + 1 > lead) lead = wrote + 1;
      if (wrote - read + 1 > lead) lead = wrote - read + 1;
    end
    return lead;
  endfunction

  localparam int SweepBudget = Buffered ? earliest_read() + 3 : 3;  // first row in to first out
  localparam bit Ascending = Forward ^ Buffered;
  localparam int unsigned FirstRow = Buffered ? NextBreak : BreakRow;
  localparam int unsigned SeamRow = Ascending ? (FirstRow + NumPhi - 1) % NumPhi :
      (FirstRow + 1) % NumPhi;
  localparam string Variant = $sformatf(
      "%s%s%s_%0d_%0d",
      Forward ? "F" : "R",
      UseSeam ? "S" : "N",
      Buffered ? "B" : "U",
      BreakRow,
      NextBreak
  );

  typedef struct packed {
    logic                    first;
    logic                    last;
    phi_t                    phi;
    cct_label_t [NumEta-1:0] tower;
  } label_row_t;

  typedef cct_label_t [NumEta-1:0] labels_t;

  // VECTORS
  int       num_events;
  int       gap        [MaxEvents];
  cct_tag_t tag        [MaxEvents];
  labels_t  in_rows    [MaxEvents] [NumPhi];
  labels_t  seam       [MaxEvents];
  labels_t  out_rows   [MaxEvents] [NumPhi];

  task automatic load(string path);
    int fd;
    int fields[3];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(fd, "%d", num_events) != 1 || num_events < 1 || num_events > MaxEvents) begin
      $fatal(1, "bad event count in %s", path);
    end
    for (int ev = 0; ev < num_events; ev++) begin
      if ($fscanf(fd, "%d %d %d", fields[0], fields[1], fields[2]) != 3) begin
        $fatal(1, "bad event line %0d in %s", ev, path);
      end
      gap[ev]      = fields[0];
      tag[ev]      = cct_tag_t'({$urandom, $urandom, $urandom, $urandom});
      tag[ev].seq  = seq_t'(fields[1]);
      tag[ev].bcid = bcid_t'(fields[2]);
      for (int r = 0; r < NumPhi; r++) begin
        if ($fscanf(fd, "%h", in_rows[ev][r]) != 1) $fatal(1, "short input in %s", path);
      end
      if ($fscanf(fd, "%h", seam[ev]) != 1) $fatal(1, "missing seam row in %s", path);
      for (int r = 0; r < NumPhi; r++) begin
        if ($fscanf(fd, "%h", out_rows[ev][r]) != 1) $fatal(1, "short output in %s", path);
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
        $display("%0d x %0d %s %s event %0d phi %0d eta %0d: got %s, expected %s (mask/valid/id)",
                 NumPhi, NumEta, Variant, what, ev, phi, e, label_text(got[e]), label_text(want[e]
                 ));
        `UNIT_FAIL($sformatf("%s mismatch", what));
      end
    end
  endtask

  // PASS UNDER TEST
  logic       in_valid;
  label_row_t in_row;
  cct_tag_t   in_tag;
  label_row_t in_seam;
  logic       out_valid;
  label_row_t out_row;
  cct_tag_t   out_tag;
  label_row_t out_seam;

  cct_sweep #(
      .Cfg      (Cfg),
      .row_t    (label_row_t),
      .Forward  (Forward),
      .BreakRow (BreakRow),
      .NextBreak(NextBreak),
      .UseSeam  (UseSeam),
      .Buffered (Buffered)
  ) u_sweep (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_row_i   (in_row),
      .in_tag_i   (in_tag),
      .in_seam_i  (in_seam),
      .out_valid_o(out_valid),
      .out_row_o  (out_row),
      .out_tag_o  (out_tag),
      .out_seam_o (out_seam)
  );

  // STIMULUS
  // The tag and the seam row hold noise away from the first row.
  int start_cycle[MaxEvents];

  initial begin
    string outdir;
    in_valid = 1'b0;
    in_row   = '0;
    in_tag   = '0;
    in_seam  = '0;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "missing +outdir");
    load($sformatf("%s/pass_%0d_%s.txt", outdir, NumEta, Variant));
    @(posedge rst_n);
    repeat (8) @(negedge clk);
    for (int ev = 0; ev < num_events; ev++) begin
      if (ev > 0) begin
        repeat (gap[ev] - NumPhi) @(negedge clk);
      end
      start_cycle[ev] = cycle;
      for (int k = 0; k < NumPhi; k++) begin
        int phi;
        phi           = Forward ? (BreakRow + k) % NumPhi : (BreakRow + NumPhi - k) % NumPhi;
        in_valid      = 1'b1;
        in_row.first  = k == 0;
        in_row.last   = k == NumPhi - 1;
        in_row.phi    = phi_t'(phi);
        in_row.tower  = in_rows[ev][phi];
        in_tag        = k == 0 ? tag[ev] : cct_tag_t'({$urandom, $urandom, $urandom, $urandom});
        in_seam.first = 1'($urandom);
        in_seam.last  = 1'($urandom);
        in_seam.phi   = phi_t'($urandom);
        in_seam.tower = k == 0 ? seam[ev] : in_rows[ev][$urandom_range(NumPhi-1)];
        @(negedge clk);
      end
      in_valid = 1'b0;
    end
  end

  // CHECKS
  int out_event = 0;
  int out_count = 0;
  int worst = 0;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      int phi;
      int ev;
      ev  = out_event;
      phi = Ascending ? (FirstRow + out_count) % NumPhi : (FirstRow + NumPhi - out_count) % NumPhi;
      if (ev >= num_events) `UNIT_FAIL($sformatf("%s row beyond the last event", Variant));
      if (out_row.phi !== phi_t'(phi) || out_row.first !== (out_count == 0) ||
          out_row.last !== (out_count == NumPhi - 1)) begin
        $display("%0d x %0d %s event %0d: row %0d came as phi %0d first %0d last %0d", NumPhi,
                 NumEta, Variant, ev, phi, out_row.phi, out_row.first, out_row.last);
        `UNIT_FAIL("pass row order");
      end
      if (out_count == 0) begin
        if (cycle - start_cycle[ev] > worst) worst = cycle - start_cycle[ev];
        if (cycle - start_cycle[ev] > SweepBudget) begin
          `UNIT_FAIL(
              $sformatf(
              "%s first row of event %0d after %0d cycles", Variant, ev, cycle - start_cycle[ev]));
        end
        if (out_tag !== tag[ev]) `UNIT_FAIL($sformatf("%s tag of event %0d", Variant, ev));
        if (Buffered) begin
          compare_labels("seam", ev, SeamRow, out_seam.tower, out_rows[ev][SeamRow]);
        end
      end
      compare_labels("row", ev, phi, out_row.tower, out_rows[ev][phi]);
      if (out_count == NumPhi - 1) begin
        out_count = 0;
        out_event++;
      end else begin
        out_count++;
      end
    end
  end

  // COMPLETION
  initial begin
    done = 1'b0;
    wait (num_events > 0 && out_event == num_events);
    $display("%0d x %0d pass %s: %0d events, first row %0d cycles after the first input row",
             NumPhi, NumEta, Variant, num_events, worst);
    done = 1'b1;
  end

endmodule
