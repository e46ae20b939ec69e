// ============================================================================
// gsb_tb_scoreboard.sv : scoreboard against the reference model
// ============================================================================

class gsb_scoreboard;
  gsb_env   env;
  gsb_model model;

  int       hists_checked;

  function new(gsb_env env, gsb_model model);
    this.env      = env;
    this.model    = model;
    hists_checked = 2;
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard: descriptors and verdicts
  // --------------------------------------------------------------------------

  int       checked_descs;
  gsb_frame frame_by_desc[string];
  gsb_frame ticks_by_tag[string]  [$];

  function automatic string dkey(int port, int tag, logic [79:0] u);
    return $sformatf("%0d_%0d_%0h", port, tag, u);
  endfunction
  int checked_verdicts;

  // Match every descriptor to the frame of its port nearest in time
  task automatic check_descriptors();
    gsb_frame by_port[NUM_PORTS_TB][$];
    foreach (by_port[p]) by_port[p].delete();
    frame_by_desc.delete();
    ticks_by_tag.delete();
    foreach (env.frames[i])
      if (env.frames[i].sent) by_port[env.frames[i].port].push_back(env.frames[i]);
    foreach (by_port[p]) by_port[p].sort() with (item.sof_edge);
    if (!env.anchored) begin
      env.fail("time was never anchored by a PPS capture");
      return;
    end

    foreach (env.frames[i]) begin
      gsb_frame f = env.frames[i];
      if (!f.sent) continue;
      f.sof_u = model.sof_u(f);
    end

    // Each descriptor to its frame
    foreach (env.mon.descs[d]) begin
      gsb_desc_t dd = env.mon.descs[d].d;
      real       ts = real'(dd.ts.u) / 65536.0;
      gsb_frame  best = null;
      real       best_error = 1.0e9;
      foreach (by_port[dd.port][k]) begin
        real e = ts - by_port[dd.port][k].sof_u;
        if (e < 0) e = -e;
        if (e < best_error) begin
          best_error = e;
          best = by_port[dd.port][k];
        end
      end
      if (best == null || best_error > 8.0) begin
        env.fail($sformatf(
                 "descriptor port %0d tag %0d ts %.3f matches no frame", dd.port, dd.tag, ts));
        continue;
      end
      if (best.desc_seen)
        env.fail($sformatf("frame %0d port %0d has two descriptors", best.id, best.port));
      best.desc_seen = 1;
      frame_by_desc[dkey(dd.port, dd.tag, dd.ts.u)] = best;
      best.hw_tag = dd.tag;
      best.hw_gen = dd.gen;
      best.hw_locked = dd.ts.locked;
      best.hw_epoch = dd.ts.epoch;
      best.hw_ts = ts;
      if (!best.in_reset && dd.ts.locked && best_error > env.worst_ts_error)
        env.worst_ts_error = best_error;
    end

    // Every frame against the model
    foreach (env.frames[i]) begin
      gsb_frame f = env.frames[i];
      int       alt_gen = 0;
      int       gen = 0;
      bit       uncertain = 0;
      if (!f.sent) continue;
      uncertain = model.near_reset(f);
      gen = model.frame_gen(f.sof_edge, env.base_gen_of_run, alt_gen);
      if (f.desc_seen && alt_gen >= 0 && model.gen_in_range(f.hw_gen, gen, alt_gen)) gen = f.hw_gen;
      f.gen = gen;
      classify(env.active[gen], f);
      env.cov.sample_frame(f);
      if (f.desc_seen && f.hw_locked) begin
        bit either = 0;
        int epoch = model.frame_epoch(f.sof_u, either);
        if (!either && f.hw_epoch != epoch)
          env.fail($sformatf(
                   "frame %0d port %0d SOF %.3f: epoch %0d, expected %0d",
                   f.id,
                   f.port,
                   f.sof_u,
                   f.hw_epoch,
                   epoch
                   ));
      end
      if (f.desc_seen) begin
        if (f.hw_gen != gen)
          env.fail($sformatf(
                   "frame %0d port %0d SOF at %.1f ns: generation %0d, expected %0d",
                   f.id,
                   f.port,
                   f.sof_edge,
                   f.hw_gen,
                   gen
                   ));
        if (f.role != int'(ROLE_TICK) && f.role != int'(ROLE_ORDER))
          env.fail($sformatf(
                   "frame %0d port %0d (%s): descriptor for a frame of role %0d",
                   f.id,
                   f.port,
                   f.template_name,
                   f.role
                   ));
        if (!uncertain && (f.hw_ts - f.sof_u > env.tol_of(f) || f.sof_u - f.hw_ts > env.tol_of(f)))
          env.fail($sformatf(
                   "frame %0d port %0d: SOF %.3f ns, model %.3f ns", f.id, f.port, f.hw_ts, f.sof_u
                   ));
      end else if (!uncertain && (f.role == int'(ROLE_TICK) || f.role == int'(ROLE_ORDER))) begin
        env.fail($sformatf(
                 "frame %0d port %0d (%s, %0d bytes): no descriptor",
                 f.id,
                 f.port,
                 f.template_name,
                 f.length
                 ));
      end
      if (f.desc_seen) checked_descs++;
    end

    // Role, group and key of each descriptor
    foreach (env.mon.descs[d]) begin
      gsb_desc_t dd = env.mon.descs[d].d;
      string     k = dkey(dd.port, dd.tag, dd.ts.u);
      gsb_frame  f = null;
      if (!frame_by_desc.exists(k)) continue;
      f = frame_by_desc[k];
      if (int'(dd.role) != f.role || int'(dd.group) != f.group || dd.key !== f.key)
        env.fail($sformatf(
                 "frame %0d port %0d: role %0d group %0d key %016h, expected %0d %0d %016h",
                 f.id,
                 f.port,
                 dd.role,
                 dd.group,
                 dd.key,
                 f.role,
                 f.group,
                 f.key
                 ));
    end
    foreach (env.frames[i]) begin
      gsb_frame f = env.frames[i];
      if (f.desc_seen && f.role == int'(ROLE_TICK))
        ticks_by_tag[$sformatf("%0d_%0d", f.port, f.hw_tag)].push_back(f);
    end
  endtask

  // One verdict per descriptor, in order per port, with the model's verdict
  function automatic void check_verdicts();
    gsb_frame pending       [NUM_PORTS_TB][$];
    int       next_desc = 0;
    foreach (pending[p]) pending[p].delete();
    foreach (env.mon.verdicts[v]) begin
      gsb_verdict_t vv = env.mon.verdicts[v].v;
      while (next_desc < env.mon.descs.size() && env.mon.descs[next_desc].t <= env.mon.verdicts[v].t) begin
        string k = dkey(
            env.mon.descs[next_desc].d.port,
            env.mon.descs[next_desc].d.tag,
            env.mon.descs[next_desc].d.ts.u
        );
        if (frame_by_desc.exists(k))
          pending[env.mon.descs[next_desc].d.port].push_back(frame_by_desc[k]);
        next_desc++;
      end
      if (vv.kind == VERDICT_FLUSH) begin
        while (pending[vv.port].size() != 0) begin
          gsb_frame f = pending[vv.port].pop_front();
          if (!f.in_reset && !model.near_reset(f))
            env.fail($sformatf(
                     "frame %0d port %0d retracted by a flush outside a reset", f.id, f.port));
          f.verdicts++;
          f.flushed = 1;
        end
        continue;
      end
      if (pending[vv.port].size() == 0) begin
        env.fail($sformatf("verdict port %0d tag %0d without a descriptor", vv.port, vv.tag));
        continue;
      end
      begin
        gsb_frame f = pending[vv.port].pop_front();
        f.verdicts++;
        f.hw_good = vv.good;
        checked_verdicts++;
        if (vv.tag != 8'(f.hw_tag))
          env.fail($sformatf("port %0d: verdict tag %0d, expected %0d", vv.port, vv.tag, f.hw_tag));
        else if (!model.near_reset(f) && vv.good != f.expected_good())
          env.fail($sformatf(
                   "frame %0d port %0d (%0d bytes, error %s): verdict good=%0d",
                   f.id,
                   f.port,
                   f.length,
                   f.err.name(),
                   vv.good
                   ));
        else if (vv.good && vv.length != LEN_W'(f.length))
          env.fail($sformatf(
                   "frame %0d port %0d: verdict length %0d, expected %0d",
                   f.id,
                   f.port,
                   vv.length,
                   f.length
                   ));
      end
    end
    for (int d = next_desc; d < env.mon.descs.size(); d++) begin
      string k = dkey(env.mon.descs[d].d.port, env.mon.descs[d].d.tag, env.mon.descs[d].d.ts.u);
      if (frame_by_desc.exists(k)) pending[env.mon.descs[d].d.port].push_back(frame_by_desc[k]);
    end
    for (int p = 0; p < NUM_PORTS_TB; p++)
    foreach (pending[p][k])
    env.fail($sformatf(
             "frame %0d port %0d tag %0d: no verdict", pending[p][k].id, p, pending[p][k].hw_tag));
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard: samples
  // --------------------------------------------------------------------------

  int samples_checked;

  function automatic gsb_frame frame_of(int port, int tag, logic [79:0] u);
    gsb_frame best = null;
    real      best_error = 1.0e9;
    real      ts = real'(u) / 65536.0;
    string    k = dkey(port, tag, u);
    if (frame_by_desc.exists(k)) return frame_by_desc[k];
    foreach (env.frames[i]) begin
      gsb_frame f = env.frames[i];
      real      e = 0;
      if (!f.desc_seen || f.port != port || f.hw_tag != tag) continue;
      e = f.hw_ts - ts;
      if (e < 0) e = -e;
      if (e < best_error) begin
        best_error = e;
        best = f;
      end
    end
    return (best_error < 2.0) ? best : null;
  endfunction

  function automatic void check_samples();
    foreach (env.mon.samples[s]) begin
      gsb_sample_t sm = env.mon.samples[s].s;
      gsb_frame    o = frame_of(sm.end_port, sm.end_tag, sm.end_ts.u);
      gsb_frame    t = null;
      order_exp    e = null;
      tick_cluster hit = null;
      real         model_latency = 0;
      real         hw_latency = real'(sm.latency) / 16.0;
      real         error = 0;
      int          epoch_o = 0;
      int          epoch_t = 0;
      bit          either_o = 0;
      bit          either_t = 0;
      if (o == null) begin
        env.fail($sformatf(
                 "sample end port %0d tag %0d matches no order frame", sm.end_port, sm.end_tag));
        continue;
      end
      if (!model.order_by_id.exists(o.id)) begin
        if (!model.near_reset(o) && !o.in_reset)
          env.fail($sformatf("sample from frame %0d port %0d, not a good order", o.id, o.port));
        continue;
      end
      e = model.order_by_id[o.id];
      e.samples_seen++;
      samples_checked++;
      if (e.samples_seen > 1)
        env.fail($sformatf("order frame %0d gave %0d samples", o.id, e.samples_seen));

      // The tick the sample names. Tags wrap within a long burst of copies,
      // so among ticks of one port, tag and key the one whose SOF lies
      // nearest the sample latency before the order is taken.
      t = null;
      begin
        string tk = $sformatf("%0d_%0d", sm.start_port, sm.start_tag);
        real   best = 0;
        if (ticks_by_tag.exists(tk))
          foreach (ticks_by_tag[tk][i]) begin
            gsb_frame c = ticks_by_tag[tk][i];
            real      miss = o.sof_u - c.sof_u - hw_latency;
            if (miss < 0) miss = -miss;
            if (c.key == o.key && c.sof_u <= o.sof_u + env.latency_tol && (t == null || miss < best))
            begin
              t    = c;
              best = miss;
            end
          end
      end
      if (t == null) begin
        env.fail($sformatf(
                 "sample of order %0d names tick port %0d tag %0d, no such tick",
                 o.id,
                 sm.start_port,
                 sm.start_tag
                 ));
        continue;
      end
      if (e.outcome == OUT_SAMPLE) begin
        foreach (e.cluster.members[m]) if (e.cluster.members[m] == t) hit = e.cluster;
      end else if (e.outcome == OUT_EITHER) begin
        foreach (e.alternatives[a])
        foreach (e.alternatives[a].members[m])
        if (e.alternatives[a].members[m] == t) hit = e.alternatives[a];
      end else begin
        env.fail($sformatf(
                 "order frame %0d port %0d: sample from tick %0d, expected %s",
                 o.id,
                 o.port,
                 t.id,
                 e.outcome.name()
                 ));
        continue;
      end
      if (hit == null) begin
        env.fail($sformatf(
                 "order frame %0d: sample from tick %0d (port %0d), expected tick %0d (port %0d)",
                 o.id,
                 t.id,
                 t.port,
                 (e.cluster != null) ? e.cluster.survivor.id : -1,
                 (e.cluster != null) ? e.cluster.survivor.port : -1
                 ));
        continue;
      end
      hit.samples_seen++;
      if (!env.active[o.gen].groups[o.group].all_match) hit.first_match_samples++;
      e.tick_seen = t;
      if (t != hit.survivor && hit.survivor.sof_u < t.sof_u - env.latency_tol)
        env.fail($sformatf(
                 "order frame %0d: sample from copy %0d, expected the earlier copy %0d",
                 o.id,
                 t.id,
                 hit.survivor.id
                 ));
      model_latency = o.sof_u - t.sof_u;
      error = hw_latency - model_latency;
      if (error < 0) error = -error;
      if (error > env.worst_latency_error && o.hw_locked && t.hw_locked)
        env.worst_latency_error = error;
      if (error > env.tol_of(o) + env.tol_of(t) - env.latency_tol)
        env.fail($sformatf(
                 "order frame %0d: latency %.3f ns, model %.3f ns", o.id, hw_latency, model_latency
                 ));
      if (int'(sm.source) != o.group)
        env.fail($sformatf("sample source %0d, expected %0d", sm.source, o.group));
      if (int'(sm.gen) != o.gen) env.fail($sformatf("sample gen %0d, expected %0d", sm.gen, o.gen));
      if (int'(sm.start_gen) != t.gen)
        env.fail($sformatf("sample start_gen %0d, expected %0d", sm.start_gen, t.gen));
      if (sm.step) env.cov.sample_step_flag();
      epoch_o = model.frame_epoch(o.sof_u, either_o);
      epoch_t = model.frame_epoch(t.sof_u, either_t);
      if (!either_o && !either_t && sm.step != (epoch_o != epoch_t))
        env.fail($sformatf(
                 "order frame %0d: step flag %0d, expected %0d (tick SOF %.3f epoch %0d, order SOF %.3f epoch %0d)",
                 o.id,
                 sm.step,
                 epoch_o != epoch_t,
                 t.sof_u,
                 t.hw_epoch,
                 o.sof_u,
                 o.hw_epoch
                 ));
      if (sm.start_locked != t.hw_locked || sm.end_locked != o.hw_locked)
        env.fail($sformatf(
                 "order frame %0d: lock flags %0d %0d, timestamps %0d %0d",
                 o.id,
                 sm.start_locked,
                 sm.end_locked,
                 t.hw_locked,
                 o.hw_locked
                 ));
      if (!model.near_reset(
              o
          ) && !model.near_reset(
              t
          ) && env.reset_windows.size() == 0 && !(t.hw_locked && o.hw_locked))
        env.fail($sformatf("order frame %0d: unlocked timestamp outside a reset", o.id));
    end

    foreach (model.orders_exp[i]) begin
      order_exp e = model.orders_exp[i];
      bit       all = env.active[e.order.gen].groups[e.order.group].all_match;
      if (e.samples_seen != 0) env.cov.sample_corr(CORR_SAMPLE, all);
      else if (e.outcome == OUT_UNMATCHED) env.cov.sample_corr(CORR_UNMATCHED, all);
      else if (e.outcome == OUT_REPEAT) env.cov.sample_corr(CORR_REPEAT, all);
      if (e.outcome == OUT_SAMPLE && e.samples_seen != 1)
        env.fail($sformatf(
                 {
                   "order frame %0d port %0d tag %0d gen %0d SOF %.3f (tick frame %0d port %0d tag %0d ",
                   "gen %0d SOF %.3f, %0d copies): %0d samples, expected 1"
                 },
                 e.order.id,
                 e.order.port,
                 e.order.hw_tag,
                 e.order.gen,
                 e.order.sof_u,
                 e.cluster.survivor.id,
                 e.cluster.survivor.port,
                 e.cluster.survivor.hw_tag,
                 e.cluster.survivor.gen,
                 e.cluster.survivor.sof_u,
                 e.cluster.members.size(),
                 e.samples_seen
                 ));
    end
    foreach (model.clusters[k])
    foreach (model.clusters[k][c]) begin
      tick_cluster cl = model.clusters[k][c];
      bit          all_match = env.active[cl.survivor.gen].groups[cl.survivor.group].all_match;

      // An order commit takes the match policy of the order's generation
      if (cl.first_match_samples > 1)
        env.fail($sformatf(
                 "tick frame %0d gave %0d samples to first-match orders",
                 cl.survivor.id,
                 cl.first_match_samples
                 ));
      if (!all_match && cl.must_match && cl.samples_seen == 0)
        env.fail($sformatf("first-match tick frame %0d gave no sample", cl.survivor.id));
      if (cl.samples_seen == 0 && cl.matched != 1) model.exp_expired_max++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard: histogram requests and banks
  // --------------------------------------------------------------------------

  hist_acc accs[string];
  int      hist_samples_checked;

  function automatic string hkey(int bank, int interval, int hist);
    return $sformatf("%0d_%0d_%0d", bank, interval, hist);
  endfunction

  // Every sample with a histogram map gives one request, in order, and every
  // request lands in the bank the stream says
  function automatic void check_hist_stream();
    int next = 0;
    accs.delete();
    foreach (env.mon.samples[s]) begin
      gsb_sample_t sm = env.mon.samples[s].s;
      map_t        m = env.active[sm.gen].maps[sm.source];
      if (!m.hist_en) continue;
      while (next < env.mon.hist_reqs.size() && env.mon.hist_reqs[next].h.kind != HIST_SAMPLE)
      next++;
      if (next >= env.mon.hist_reqs.size()) begin
        env.fail($sformatf(
                 "sample %0d (source %0d gen %0d) has no histogram request", s, sm.source, sm.gen));
        break;
      end
      begin
        gsb_hist_req_t h = env.mon.hist_reqs[next].h;
        if (int'(h.hist) != m.hist || h.value != sm.latency || h.gen != sm.gen)
          env.fail($sformatf(
                   "histogram request %0d: hist %0d value %0d gen %0d, expected %0d %0d %0d",
                   next,
                   h.hist,
                   h.value,
                   h.gen,
                   m.hist,
                   sm.latency,
                   sm.gen
                   ));
      end
      next++;
      hist_samples_checked++;
    end
    for (int i = next; i < env.mon.hist_reqs.size(); i++)
    if (env.mon.hist_reqs[i].h.kind == HIST_SAMPLE)
      env.fail($sformatf("histogram request %0d without a sample", i));

    foreach (env.mon.hist_reqs[i]) begin
      gsb_hist_req_t h = env.mon.hist_reqs[i].h;
      string         k;
      hist_acc       a = null;
      int            bin = 0;
      if (h.kind != HIST_SAMPLE) continue;
      k = hkey(h.bank, h.interval, h.hist);
      if (!accs.exists(k)) accs[k] = new();
      a   = accs[k];
      bin = hist_bin(env.active[h.gen].hmaps[h.hist], h.value);
      a.counts[bin]++;
      if (a.count == 0 || h.value < a.min_value) a.min_value = h.value;
      if (a.count == 0 || h.value > a.max_value) a.max_value = h.value;
      a.count++;
      a.sum   = a.sum + 64'(longint'(h.value));
      a.sumsq = a.sumsq + 96'(longint'(h.value) * longint'(h.value));
      if (a.gens.size() == 0 || a.gens[$] != int'(h.gen)) a.gens.push_back(h.gen);
    end

    // A bank never mixes two maps
    foreach (accs[k]) begin
      hist_acc a = accs[k];
      int      h = 0;
      void'($sscanf(k, "%*d_%*d_%d", h));
      foreach (a.gens[g])
      if (env.active[a.gens[g]].hmaps[h] != env.active[a.gens[0]].hmaps[h])
        env.fail(
            $sformatf(
            "histogram bank %s mixes the maps of generations %0d and %0d", k, a.gens[0], a.gens[g]
            ));
    end
  endfunction

  // Requests and maps for the NumPy recomputation
  function automatic void dump_requests();
    bit seen[int];
    if (env.dump_fd == 0) return;
    foreach (env.mon.hist_reqs[i]) begin
      gsb_hist_req_t h = env.mon.hist_reqs[i].h;
      if (h.kind != HIST_SAMPLE) continue;
      $fdisplay(env.dump_fd, "S %0d %0d %0d %0d %0d", h.bank, h.interval, h.hist, h.gen, h.value);
      if (!seen.exists(int'(h.gen) * 64 + int'(h.hist))) begin
        hmap_t m = env.active[h.gen].hmaps[h.hist];
        seen[int'(h.gen)*64+int'(h.hist)] = 1;
        $fdisplay(env.dump_fd, "M %0d %0d %0d %0d %0d", h.gen, h.hist, m.linear, m.shift, m.offset);
      end
    end
  endfunction

  int bins_checked;

  // Read the frozen bank of one histogram and compare it with the model
  task automatic check_frozen(int h);
    logic    [31:0] status = '0;
    logic    [31:0] interval = '0;
    logic    [31:0] lo = '0;
    logic    [31:0] hi = '0;
    logic    [31:0] word = '0;
    hist_acc        a = null;
    string          k;
    longint         total = 0;
    longint         count = 0;
    logic    [63:0] sum = '0;
    logic    [95:0] sumsq = '0;
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), status);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_FROZEN_INTERVAL), interval);
    k = hkey(status[2], interval[15:0], h);
    if (accs.exists(k)) a = accs[k];
    else a = new();
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_LO(h)), lo);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_HI(h)), hi);
    count = {hi[15:0], lo};
    if (count != a.count)
      env.fail($sformatf("hist %0d bank %s: count %0d, model %0d", h, k, count, a.count));
    if (a.count != 0) begin
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_MIN(h)), word);
      if (int'(word) != a.min_value)
        env.fail($sformatf("hist %0d: min %0d, model %0d", h, int'(word), a.min_value));
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_MAX(h)), word);
      if (int'(word) != a.max_value)
        env.fail($sformatf("hist %0d: max %0d, model %0d", h, int'(word), a.max_value));
    end
    env.bus.rd64(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_SUM_LO(h)), sum);
    if (sum != a.sum) env.fail($sformatf("hist %0d: sum %0h, model %0h", h, sum, a.sum));
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_SUMSQ(h, 0)), sumsq[31:0]);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_SUMSQ(h, 1)), sumsq[63:32]);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_SUMSQ(h, 2)), sumsq[95:64]);
    if (sumsq != a.sumsq)
      env.fail($sformatf("hist %0d: sum of squares %0h, model %0h", h, sumsq, a.sumsq));
    for (int b = 0; b < 512; b++) begin
      env.bus.rd(reg_addr(GSB_HIST_BIN_LO(h, b), 0), lo);
      hi = '0;
      if (lo != 0 || a.counts[b] != 0 || b == 0 || b == 511)
        env.bus.rd(reg_addr(GSB_HIST_BIN_HI(h, b), 0), hi);
      if ({hi[15:0], lo} != a.counts[b])
        env.fail($sformatf("hist %0d bin %0d: %0d, model %0d", h, b, {hi[15:0], lo}, a.counts[b]));
      total += {hi[15:0], lo};
      if (env.dump_fd != 0)
        $fdisplay(
            env.dump_fd, "B %0d %0d %0d %0d %0d", status[2], interval[15:0], h, b, {hi[15:0], lo}
        );
      bins_checked++;
    end
    if (total != count)
      env.fail($sformatf("hist %0d: bins add up to %0d, count %0d", h, total, count));
    for (int q = 0; q < 4; q++) begin
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_QUANTILE_RESULT(h, q)), word);
      if (env.dump_fd != 0)
        $fdisplay(
            env.dump_fd,
            "Q %0d %0d %0d %0d %0d %0d",
            status[2],
            interval[15:0],
            h,
            q,
            word[31],
            word[8:0]
        );
    end
    if (env.dump_fd != 0) begin
      $fdisplay(env.dump_fd, "C %0d %0d %0d %0d %0d %0d %0d %0h", status[2], interval[15:0], h,
                count, a.min_value, a.max_value, $signed(sum), sumsq);
    end
    $display("hist %0d interval %0d bank %0d: count %0d checked", h, interval[15:0], status[2],
             count);
  endtask

  // ----------------------------------------------------------------------------
  // Scoreboard: counters
  // ----------------------------------------------------------------------------

  task automatic check_counters();
    corr_counts_t c = '{default: 0};
    env.read_corr(c);
    $display(
        "correlator: unmatched %0d [%0d..%0d] repeats %0d [%0d..%0d] duplicates %0d (%0d) retracts %0d (%0d) samples %0d [%0d..%0d] table full %0d stale %0d expired %0d",
        c.unmatched, model.exp_unmatched_min, model.exp_unmatched_max, c.repeats,
        model.exp_repeats_min, model.exp_repeats_max, c.duplicates, model.exp_duplicates,
        c.retracts, model.exp_retracts, c.samples, model.exp_samples_min, model.exp_samples_max,
        c.table_full, c.stale, c.expired);
    if (env.reset_windows.size() == 0 || model.resets_resolved) begin
      if (c.unmatched < model.exp_unmatched_min || c.unmatched > model.exp_unmatched_max)
        env.fail("UNMATCHED outside the model's range");
      if (c.repeats < model.exp_repeats_min || c.repeats > model.exp_repeats_max)
        env.fail("REPEATS outside the model's range");
      if (c.duplicates != model.exp_duplicates) env.fail("DUPLICATES differs from the model");
      if (c.retracts != model.exp_retracts) env.fail("RETRACTS differs from the model");
      if (c.samples < model.exp_samples_min || c.samples > model.exp_samples_max)
        env.fail("SAMPLES outside the model's range");
    end
    if (c.samples != env.mon.samples.size())
      env.fail($sformatf("SAMPLES %0d, %0d seen on the channel", c.samples, env.mon.samples.size()
               ));
    begin
      logic [31:0] waits;
      env.bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_WAITS), waits);
      if (waits != 0) env.cov.sample_corr(CORR_WAIT, 0);
    end
    if (c.expired != 0) env.cov.sample_corr(CORR_EXPIRED, 0);
    if (c.duplicates != 0) env.cov.sample_corr(CORR_DUPLICATE, 0);
    if (c.retracts != 0) env.cov.sample_corr(CORR_RETRACT, 0);
    if (c.table_full != 0) env.cov.sample_corr(CORR_TABLE_FULL, 0);
    if (c.table_full != model.exp_table_full)
      env.fail($sformatf("TABLE_FULL %0d, model %0d", c.table_full, model.exp_table_full));
    if (c.stale != 0) env.fail("STALE_PENDING moved");
  endtask

  // Whole check after a scenario's traffic has drained
  task automatic check_all(bit hist = 1);
    model.close_windows();
    check_descriptors();
    check_verdicts();
    model.model_correlate();
    check_samples();
    check_counters();
    if (hist) env.swap_and_scan();
    check_hist_stream();
    if (hist) for (int h = 0; h < hists_checked; h++) check_frozen(h);
    $display(
        "checked: %0d frames, %0d descriptors, %0d verdicts, %0d samples, %0d histogram requests, %0d bins",
        env.frames.size(), checked_descs, checked_verdicts, samples_checked, hist_samples_checked,
        bins_checked);
    $display("commits held past the 64-cycle bound: %0d", model.held_commits);
    $display("largest SOF error %.3f ns, largest latency error %.3f ns (tolerance %.1f ns)",
             env.worst_ts_error, env.worst_latency_error, env.latency_tol);
  endtask

  // Generation boundary seen in the frames against each commit write
  function automatic void measure_boundaries();
    foreach (env.mon.commits[c])
    $display(
        "commit of generation %0d accepted at %.1f ns, T_c near %.1f ns",
        env.mon.commits[c].gen,
        env.mon.commits[c].t - CORE_PERIOD,
        env.mon.commits[c].t + (COMMIT_LEAD - 1) * CORE_PERIOD
    );
    foreach (env.gen_windows[i])
    $display(
        "commit write for generation %0d done at %.1f ns",
        env.gen_windows[i].gen,
        env.gen_windows[i].start
    );
    foreach (env.gen_windows[i]) begin
      realtime last_old = 0;
      realtime first_new = 1.0e12;
      foreach (env.frames[k]) begin
        gsb_frame f = env.frames[k];
        if (!f.desc_seen) continue;
        if (f.hw_gen == env.gen_windows[i].gen && f.sof_edge < first_new) first_new = f.sof_edge;
        if (f.hw_gen == ((env.gen_windows[i].gen - 1) & 255) && f.sof_edge > last_old)
          last_old = f.sof_edge;
      end
      if (first_new < 1.0e12 && last_old > 0) begin
        real cycles_hi = (first_new - env.gen_windows[i].start) / CORE_PERIOD;
        real cycles_lo = (last_old - env.gen_windows[i].start) / CORE_PERIOD;
        $display(
            "generation %0d: boundary between %.1f and %.1f core cycles after the commit write",
            env.gen_windows[i].gen, cycles_lo, cycles_hi);
        if (last_old > first_new + 1.0)
          env.fail($sformatf(
                   "generation %0d: frames of the old generation after the first new one",
                   env.gen_windows[i].gen
                   ));
        if (cycles_lo > 64.0)
          env.fail($sformatf("generation %0d boundary after 64 core cycles", env.gen_windows[i].gen
                   ));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Directed checks
  // --------------------------------------------------------------------------

  gsb_frame must_order [$];
  gsb_frame must_tick  [$];
  gsb_frame never_order[$];

  function automatic void expect_pair(gsb_frame order, gsb_frame tick);
    must_order.push_back(order);
    must_tick.push_back(tick);
  endfunction

  function automatic void check_directed();
    foreach (must_order[i]) begin
      gsb_frame o = must_order[i];
      if (!model.order_by_id.exists(
              o.id
          ) || model.order_by_id[o.id].samples_seen != 1 ||
              model.order_by_id[o.id].tick_seen != must_tick[i])
        env.fail($sformatf(
                 "directed: order frame %0d (port %0d) must give one sample from tick frame %0d (port %0d)",
                 o.id,
                 o.port,
                 must_tick[i].id,
                 must_tick[i].port
                 ));
    end
    foreach (never_order[i]) begin
      gsb_frame o = never_order[i];
      if (model.order_by_id.exists(o.id) && model.order_by_id[o.id].samples_seen != 0)
        env.fail($sformatf("directed: order frame %0d (port %0d) must give no sample", o.id, o.port
                 ));
    end
  endfunction
endclass
