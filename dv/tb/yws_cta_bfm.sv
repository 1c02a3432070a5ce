// ============================================================================
// yws_cta_bfm.sv : CTA dispatcher for warp launch and retire
// ============================================================================

module yws_cta_bfm
  import yws_pkg::*;
  import yws_prog_pkg::*;
  import yws_tb_pkg::*;
(
    input  logic    clk,
    input  logic    ws_env_rst_n,
    output logic    cta_ws_launch_valid_x,
    input  logic    ws_cta_launch_ready_x,
    output launch_t cta_ws_launch_x,
    input  logic    ws_cta_retire_valid_x,
    output logic    cta_ws_retire_ready_x,
    input  retire_t ws_cta_retire_x
);

  typedef struct {
    int      index;
    launch_t launch;
  } entry_t;

  entry_t  queue                  [        $];
  entry_t  current;
  bit      launch_valid;
  bit      in_reset = 1;
  bit      live                   [NUM_WARPS];
  cta_t    live_cta               [NUM_WARPS];
  longint  run_start;
  int      run_total;
  int      run_launched;
  int      run_retired;
  longint  first_launch_edge = -1;
  bit      retire_waiting;
  retire_t retire_offered;

  // ==========================================================================
  // Test interface
  // ==========================================================================

  // Queue every launch of a kernel, in order
  function automatic void run(yws_kernel job);
    entry_t entry;
    queue.delete();
    foreach (job.launches[index]) begin
      entry.index  = index;
      entry.launch = job.launches[index];
      queue.push_back(entry);
    end
    run_total    = job.launches.size();
    run_launched = 0;
    run_retired  = 0;
    run_start    = cycle;
  endfunction

  function automatic bit done();
    return queue.size() == 0 && !launch_valid && run_launched == run_total &&
        run_retired == run_launched;
  endfunction

  function automatic int live_warps();
    int count;
    count = 0;
    foreach (live[warp]) count += int'(live[warp]);
    return count;
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  function automatic void drive_idle();
    cta_ws_launch_valid_x = 1'b0;
    cta_ws_launch_x       = '0;
    cta_ws_retire_ready_x = 1'b0;
  endfunction

  function automatic void enter_reset();
    if (!in_reset) begin
      queue.delete();
      foreach (live[warp]) live[warp] = 0;
      run_total          = 0;
      run_launched       = 0;
      run_retired        = 0;
      faults_since_reset = 0;
      faults_seen.delete();
      first_launch_edge = -1;
    end
    in_reset       = 1;
    launch_valid   = 0;
    retire_waiting = 0;
    drive_idle();
  endfunction

  // ==========================================================================
  // Edge
  // ==========================================================================

  function automatic void sample ();
    retire_t record;
    int      warp;

    // A free warp slot takes its launch
    if (launch_valid && !live[current.launch.warp] && ws_cta_launch_ready_x !== 1'b1) begin
      fail($sformatf("launch of free warp %0d not taken", current.launch.warp));
    end

    // Offered record held until taken
    if (retire_waiting && (ws_cta_retire_valid_x !== 1'b1 || ws_cta_retire_x !== retire_offered)) begin
      fail($sformatf(
           "retire record of warp %0d withdrawn or changed before it was taken", retire_offered.warp
           ));
    end
    retire_waiting = ws_cta_retire_valid_x && !cta_ws_retire_ready_x;
    retire_offered = ws_cta_retire_x;

    if (ws_cta_retire_valid_x && cta_ws_retire_ready_x) begin
      record = ws_cta_retire_x;
      warp   = int'(record.warp);
      if (warp >= NUM_WARPS || !live[warp])
        fail($sformatf("retire of warp %0d never launched", warp));
      if (record.cta != live_cta[warp]) begin
        fail($sformatf(
             "warp %0d retired with cta %0d, launched with %0d", warp, record.cta, live_cta[warp]));
      end
      live[warp] = 0;
      model.retire(record);
      run_retired++;
      tb_retired++;
      if (record.status != STATUS_EXIT) begin
        faults_since_reset++;
        faults_seen.push_back(record);
      end
      progress();
    end

    if (launch_valid && ws_cta_launch_ready_x) begin
      warp = int'(current.launch.warp);
      if (live[warp]) fail($sformatf("launch of warp %0d accepted while it is live", warp));
      live[warp]     = 1;
      live_cta[warp] = current.launch.cta;
      model.launch(current.launch);
      run_launched++;
      tb_launched++;
      if (first_launch_edge < 0) first_launch_edge = cycle;
      launch_valid = 0;
    end
  endfunction

  // ==========================================================================
  // Drive
  // ==========================================================================

  // A held launch stays queued while later ones go ahead. A launch queued
  // in reset is offered in the first cycle after it, because the reset
  // tests check that it is taken there. The gap is still drawn in that
  // cycle and ignored, so the random sequence of a seed is unchanged.
  function automatic void drive();
    bit held;
    bit first;
    first    = in_reset;
    in_reset = 0;
    if (!launch_valid && (!chance(launch_gap_pct) || first)) begin
      foreach (queue[position]) begin
        held = queue[position].index >= hold_launch_index &&
            queue[position].index < hold_launch_index + hold_launch_count &&
            cycle < run_start + longint'(hold_launch_cycles);
        if (!held) begin
          current = queue[position];
          queue.delete(position);
          launch_valid = 1;
          break;
        end
      end
    end
    cta_ws_launch_valid_x = launch_valid;
    cta_ws_launch_x       = launch_valid ? current.launch : '0;
    cta_ws_retire_ready_x = chance(retire_ready_pct);
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================

  initial begin
    drive_idle();
    forever begin
      @(posedge clk or negedge ws_env_rst_n);
      if (ws_env_rst_n === 1'b1) sample ();
      else enter_reset();

      @(negedge clk);
      if (ws_env_rst_n !== 1'b1) enter_reset();
      else drive();
    end
  end

endmodule
