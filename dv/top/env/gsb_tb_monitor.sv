// ============================================================================
// gsb_tb_monitor.sv : internal channel monitor
// ============================================================================

class gsb_chan_monitor;
  virtual gsb_chan_if vif;
  desc_obs_t          descs      [$];
  vrd_obs_t           verdicts   [$];
  smp_obs_t           samples    [$];
  hist_obs_t          hist_reqs  [$];
  commit_obs_t        commits    [$];
  bit                 monitor_on;

  function new(virtual gsb_chan_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    descs.delete();
    verdicts.delete();
    samples.delete();
    hist_reqs.delete();
    commits.delete();
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && monitor_on) begin
        if (vif.desc_valid && vif.desc_ready) descs.push_back('{$realtime, vif.desc});
        if (vif.verdict_valid && vif.verdict_ready) verdicts.push_back('{$realtime, vif.verdict});
        if (vif.sample_valid && vif.sample_ready) samples.push_back('{$realtime, vif.sample});
        if (vif.hist_valid) hist_reqs.push_back('{$realtime, vif.hist_req});
        if (vif.commit_valid)
          commits.push_back('{$realtime, int'(vif.commit_gen), vif.commit_map_swap});
      end
    end
  endtask
endclass
