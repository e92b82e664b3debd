module tb_ingest_bench
  import cct_pkg::*;
#(
    parameter cct_cfg_t Cfg = CfgLarge,
    parameter string Prefix = "large",
    localparam int unsigned NumLanes = Cfg.num_lanes,
    localparam int unsigned NumEta = Cfg.num_eta
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   cycles
);

  localparam int unsigned MaxReports = 20;
  localparam int unsigned MaxCases = 32;

  typedef struct packed {
    logic                        first;
    logic                        last;
    phi_t                        phi;
    cct_raw_tower_t [NumEta-1:0] tower;
  } lane_row_t;

  // DUT
  logic                                           rst_n;
  logic             [NumLanes-1:0][LaneWidth-1:0] lane_data;
  logic             [NumLanes-1:0]                lane_valid;
  logic             [NumLanes-1:0]                lane_start;
  logic             [NumLanes-1:0]                lane_enable;
  logic                                           resync;
  cct_settings_t                                  settings_active;
  cct_settings_t                                  settings_shadow;
  logic                                           commit_pending;
  logic                                           bank;
  logic                                           commit_apply;
  logic                                           locked;
  logic                                           ever_locked;
  logic                                           resync_active;
  logic             [         6:0]                phase;
  logic             [NumLanes-1:0][          4:0] lane_skew;
  logic             [NumLanes-1:0]                lane_err;
  logic             [NumLanes-1:0]                lane_accept;
  logic                                           t0;
  cct_tag_t                                       t0_tag;
  logic                                           row_valid;
  lane_row_t                                      row;
  cct_tag_t                                       row_tag;
  logic                                           lane_fail_valid;
  logic             [NumLanes-1:0]                lane_fail;
  logic                                           flag_valid;
  cct_flag_report_t                               flag;

  cct_ingest #(
      .Cfg  (Cfg),
      .row_t(lane_row_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .lane_data_i      (lane_data),
      .lane_valid_i     (lane_valid),
      .lane_start_i     (lane_start),
      .lane_enable_i    (lane_enable),
      .resync_i         (resync),
      .settings_active_i(settings_active),
      .settings_shadow_i(settings_shadow),
      .commit_pending_i (commit_pending),
      .bank_i           (bank),
      .commit_apply_o   (commit_apply),
      .locked_o         (locked),
      .ever_locked_o    (ever_locked),
      .resync_active_o  (resync_active),
      .phase_o          (phase),
      .lane_skew_o      (lane_skew),
      .lane_err_o       (lane_err),
      .lane_accept_o    (lane_accept),
      .t0_o             (t0),
      .t0_tag_o         (t0_tag),
      .row_valid_o      (row_valid),
      .row_o            (row),
      .row_tag_o        (row_tag),
      .lane_fail_valid_o(lane_fail_valid),
      .lane_fail_o      (lane_fail),
      .flag_valid_o     (flag_valid),
      .flag_o           (flag)
  );

  // VECTORS
  int stim_file;
  int exp_file;
  string case_names[MaxCases];
  int case_errors[MaxCases];
  int num_cases;

  task automatic open_files();
    string outdir;
    string line;
    int names_file;
    if (!$value$plusargs("outdir=%s", outdir)) begin
      $fatal(1, "%s: +outdir= is missing", Prefix);
    end
    stim_file  = $fopen({outdir, "/", Prefix, "_stim.txt"}, "r");
    exp_file   = $fopen({outdir, "/", Prefix, "_exp.txt"}, "r");
    names_file = $fopen({outdir, "/", Prefix, "_cases.txt"}, "r");
    if (stim_file == 0 || exp_file == 0 || names_file == 0) begin
      $fatal(1, "%s: cannot open the vectors in %s", Prefix, outdir);
    end
    num_cases = 0;
    while ($fgets(
        line, names_file
    ) > 0) begin
      if (num_cases >= MaxCases) begin
        $fatal(1, "%s: too many cases", Prefix);
      end
      case_names[num_cases]  = line.substr(0, line.len() - 2);
      case_errors[num_cases] = 0;
      num_cases++;
    end
    $fclose(names_file);
  endtask

  // Inputs of one cycle
  int unsigned case_index;
  int unsigned case_cycle;
  int unsigned previous_case;

  function automatic bit read_stim();
    int fields;
    int unsigned index;
    logic reset_value;
    logic [NumLanes-1:0] enable_value;
    logic resync_value;
    logic pending_value;
    logic bank_value;
    cct_settings_t active_value;
    cct_settings_t shadow_value;
    logic [NumLanes-1:0] valid_value;
    logic [NumLanes-1:0] start_value;
    logic [NumLanes-1:0][LaneWidth-1:0] data_value;
    fields = $fscanf(
        stim_file,
        "%d %d %h %d %d %d %h %h %h %h %h\n",
        index,
        reset_value,
        enable_value,
        resync_value,
        pending_value,
        bank_value,
        active_value,
        shadow_value,
        valid_value,
        start_value,
        data_value
    );
    if (fields != 11) begin
      return 1'b0;
    end
    case_index = index;
    rst_n = reset_value;
    lane_enable = enable_value;
    resync = resync_value;
    commit_pending = pending_value;
    bank = bank_value;
    settings_active = active_value;
    settings_shadow = shadow_value;
    lane_valid = valid_value;
    lane_start = start_value;
    lane_data = data_value;
    return 1'b1;
  endfunction

  // Expected outputs of one cycle
  logic check_value;
  logic exp_t0;
  cct_tag_t exp_tag;
  logic exp_apply;
  logic exp_row_valid;
  logic exp_first;
  logic exp_last;
  logic [6:0] exp_phi;
  logic [NumEta-1:0][15:0] exp_towers;
  cct_tag_t exp_row_tag;
  logic exp_fail_valid;
  logic [NumLanes-1:0] exp_fail;
  logic [NumLanes-1:0] exp_err;
  cct_flag_report_t exp_flag;
  logic exp_locked;
  logic exp_ever_locked;
  logic exp_resync_active;
  logic exp_phase_check;
  logic [6:0] exp_phase;
  logic [NumLanes-1:0][4:0] exp_skew;
  logic exp_accept_check;
  logic [NumLanes-1:0] exp_accept;

  function automatic void read_expected();
    int fields;
    fields = $fscanf(exp_file, "%d", check_value);
    if (fields != 1) begin
      $fatal(1, "%s: expected vectors end early", Prefix);
    end
    if (!check_value) begin
      return;
    end
    fields = $fscanf(
        exp_file,
        " %d %h %d %d %d %d %d %h %h %d %h %h %h %d %d %d %d %d %h %d %h\n",
        exp_t0,
        exp_tag,
        exp_apply,
        exp_row_valid,
        exp_first,
        exp_last,
        exp_phi,
        exp_towers,
        exp_row_tag,
        exp_fail_valid,
        exp_fail,
        exp_err,
        exp_flag,
        exp_locked,
        exp_ever_locked,
        exp_resync_active,
        exp_phase_check,
        exp_phase,
        exp_skew,
        exp_accept_check,
        exp_accept
    );
    if (fields != 21) begin
      $fatal(1, "%s: unreadable expected line, %0d fields", Prefix, fields);
    end
  endfunction

  // CHECKS
  task automatic mismatch(string what, logic [255:0] got, logic [255:0] want);
    errors++;
    case_errors[case_index]++;
    if (errors <= MaxReports) begin
      $display("%s %s cycle %0d: %s is %0h, expected %0h", Prefix, case_names[case_index],
               case_cycle, what, got, want);
    end
  endtask

  task automatic compare();
    if (!check_value) begin
      return;
    end
    if (t0 !== exp_t0) mismatch("t0", 256'(t0), 256'(exp_t0));
    if (exp_t0 && t0_tag !== exp_tag) mismatch("t0 tag", 256'(t0_tag), 256'(exp_tag));
    if (commit_apply !== exp_apply) begin
      mismatch("commit apply", 256'(commit_apply), 256'(exp_apply));
    end
    if (row_valid !== exp_row_valid) begin
      mismatch("row valid", 256'(row_valid), 256'(exp_row_valid));
    end
    if (exp_row_valid) begin
      if (row.first !== exp_first || row.last !== exp_last || row.phi !== exp_phi) begin
        mismatch("row first, last, phi", 256'({row.first, row.last, row.phi}), 256'({
                 exp_first, exp_last, exp_phi}));
      end
      for (int e = 0; e < NumEta; e++) begin
        if (row.tower[e] !== exp_towers[e]) begin
          mismatch($sformatf("row %0d tower %0d", exp_phi, e), 256'(row.tower[e]),
                   256'(exp_towers[e]));
        end
      end
      if (exp_first && row_tag !== exp_row_tag) begin
        mismatch("row tag", 256'(row_tag), 256'(exp_row_tag));
      end
    end
    if (lane_fail_valid !== exp_fail_valid) begin
      mismatch("lane fail valid", 256'(lane_fail_valid), 256'(exp_fail_valid));
    end
    if (flag_valid !== exp_fail_valid) begin
      mismatch("flag valid", 256'(flag_valid), 256'(exp_fail_valid));
    end
    if (exp_fail_valid) begin
      if (lane_fail !== exp_fail) mismatch("lane fail", 256'(lane_fail), 256'(exp_fail));
      if (flag !== exp_flag) mismatch("flag", 256'(flag), 256'(exp_flag));
    end
    if (lane_err !== exp_err) mismatch("lane err", 256'(lane_err), 256'(exp_err));
    if (locked !== exp_locked) mismatch("locked", 256'(locked), 256'(exp_locked));
    if (ever_locked !== exp_ever_locked) begin
      mismatch("ever locked", 256'(ever_locked), 256'(exp_ever_locked));
    end
    if (resync_active !== exp_resync_active) begin
      mismatch("resync active", 256'(resync_active), 256'(exp_resync_active));
    end
    if (exp_phase_check && phase !== exp_phase) begin
      mismatch("phase", 256'(phase), 256'(exp_phase));
    end
    if (lane_skew !== exp_skew) mismatch("lane skew", 256'(lane_skew), 256'(exp_skew));
    if (exp_accept_check && lane_accept !== exp_accept) begin
      mismatch("lane accept", 256'(lane_accept), 256'(exp_accept));
    end
  endtask

  // RUN
  initial begin
    done = 1'b0;
    errors = 0;
    cycles = 0;
    rst_n = 1'b0;
    lane_data = '0;
    lane_valid = '0;
    lane_start = '0;
    lane_enable = '0;
    resync = 1'b0;
    settings_active = '0;
    settings_shadow = '0;
    commit_pending = 1'b0;
    bank = 1'b0;
    open_files();
    previous_case = 0;
    case_cycle = 0;

    forever begin
      @(posedge clk);
      #1;
      if (!read_stim()) begin
        break;
      end
      if (case_index != previous_case) begin
        case_cycle = 0;
        previous_case = case_index;
      end
      read_expected();
      @(negedge clk);
      compare();
      case_cycle++;
      cycles++;
    end

    for (int i = 0; i < num_cases; i++) begin
      $display("%s %-24s %s", Prefix, case_names[i], case_errors[i] == 0 ? "ok" : "FAILED");
    end
    $fclose(stim_file);
    $fclose(exp_file);
    done = 1'b1;
  end

endmodule
