// ============================================================================
// gsb_tb_model.sv : transaction-level reference model
// ============================================================================

class gsb_model;
  gsb_env env;

  function new(gsb_env env);
    this.env = env;
  endfunction

  function real model_u(realtime t);
    return env.u_at(t);
  endfunction

  // The start character is driven at one port edge and sampled at the next
  // (sof_edge). Its cycle, and so its timestamp, starts at the earlier edge.
  function real sof_u(gsb_frame f);
    return env.u_at(f.sof_edge - env.port_period[f.port]) + real'(f.lane) * LANE_NS;
  endfunction

  // --------------------------------------------------------------------------
  // Model: generation and epoch of each frame
  // --------------------------------------------------------------------------

  // A commit with a free slot reaches T_c within 64 core cycles of its write,
  // so a frame may carry either generation only inside that span (two cycles
  // more for the replica error). A held commit has no such bound, and its
  // window is closed at the acceptance seen on the commit channel instead.
  int held_commits;

  function automatic void close_windows();
    held_commits = 0;
    foreach (env.gen_windows[i]) begin
      realtime bound = env.gen_windows[i].start + (COMMIT_BOUND_CYCLES + 2) * CORE_PERIOD;
      env.gen_windows[i].stop = bound;
      foreach (env.mon.commits[c]) begin
        if (env.mon.commits[c].gen == env.gen_windows[i].gen &&
            env.mon.commits[c].t >= env.gen_windows[i].start) begin
          realtime seen = env.mon.commits[c].t + (COMMIT_LEAD + 2) * CORE_PERIOD;
          if (seen > bound) begin
            env.gen_windows[i].stop = seen;
            held_commits++;
          end
          break;
        end
      end
    end
  endfunction

  // Oldest generation a frame starting at t may carry, and in newest the
  // latest one whose commit window has opened (-1 when none is open). Windows
  // of commits written back to back overlap, and any generation between the
  // two is allowed there.
  function automatic int frame_gen(realtime t, int base_gen, output int newest);
    int gen = base_gen;
    newest = -1;
    foreach (env.gen_windows[i]) begin
      if (t >= env.gen_windows[i].stop) gen = env.gen_windows[i].gen;
      else if (t >= env.gen_windows[i].start) newest = env.gen_windows[i].gen;
    end
    return gen;
  endfunction

  function automatic bit gen_in_range(int gen, int oldest, int newest);
    return ((gen - oldest) & 255) <= ((newest - oldest) & 255);
  endfunction

  function automatic int frame_epoch(real u, output bit either);
    int epoch = env.base_epoch;
    either = 0;
    foreach (env.steps[i]) begin
      if (u >= env.steps[i].u_apply + 3.0) epoch = env.steps[i].epoch;
      else if (u > env.steps[i].u_apply - 3.0) either = 1;
    end
    return epoch;
  endfunction

  // Set once every frame near a port reset has its fate decided from the
  // channels, after which the model predicts exactly
  bit resets_resolved;

  function automatic bit near_reset(gsb_frame f);
    if (f.resolved) return 0;
    foreach (env.reset_windows[i])
    if (env.reset_windows[i].port == f.port && f.sof_edge >= env.reset_windows[i].start - 4000.0 &&
        f.sof_edge <= env.reset_windows[i].stop)
      return 1;
    return 0;
  endfunction
  // --------------------------------------------------------------------------
  // Model: correlation
  // --------------------------------------------------------------------------

  tick_cluster clusters[string]        [$];
  order_exp    order_by_id[int];
  order_exp    orders_exp          [$];
  int          exp_unmatched_min;
  int          exp_unmatched_max;
  int          exp_repeats_min;
  int          exp_repeats_max;
  int          exp_duplicates;
  int          exp_retracts;
  int          exp_samples_min;
  int          exp_samples_max;
  int          exp_expired_max;
  int          exp_table_full;
  bit          table_full_ids[int];

  function automatic string ckey(int group, logic [63:0] key);
    return $sformatf("%0d_%016h", group, key);
  endfunction

  function automatic bit usable(gsb_frame f, int role);
    return f.sent && f.desc_seen && f.role == role && !near_reset(f) && !f.in_reset;
  endfunction

  // Each port retires its ticks and orders in SOF order. An order whose lookup
  // found its earliest candidate still PENDING also waits for that tick to
  // retire, so a long tick on one port delays every later frame of the order's
  // port. First-match goes to the order that retires first.
  function automatic void retire_times();
    gsb_frame ring[$];
    realtime last[NUM_PORTS_TB];
    foreach (last[p]) last[p] = 0;
    foreach (env.frames[i]) begin
      gsb_frame f = env.frames[i];
      if (f.sent && f.desc_seen && (f.role == int'(ROLE_TICK) || f.role == int'(ROLE_ORDER)))
        ring.push_back(f);
    end
    ring.sort() with (item.sof_edge);
    foreach (ring[i]) begin
      gsb_frame f = ring[i];
      realtime  t = f.eof_time;
      if (last[f.port] > t) t = last[f.port];
      if (f.role == int'(ROLE_ORDER)) begin
        gsb_frame first = null;
        realtime  lookup = f.sof_edge + real'((f.length < 128) ? f.length : 128) * LANE_NS + 60.0;
        for (int j = 0; j < i; j++) begin
          gsb_frame c = ring[j];
          if (c.role == int'(ROLE_TICK) && c.key == f.key && c.group == f.group &&
              (first == null || c.sof_edge < first.sof_edge))
            first = c;
        end
        if (first != null && first.eof_time > lookup && first.retire_time > t)
          t = first.retire_time;
      end
      f.retire_time = t;
      last[f.port]  = t;
    end
  endfunction

  function automatic void model_correlate();
    gsb_frame ticks [$];
    gsb_frame orders[$];
    ticks.delete();
    orders.delete();
    clusters.delete();
    orders_exp.delete();
    order_by_id.delete();
    exp_unmatched_min = 0;
    exp_unmatched_max = 0;
    exp_repeats_min = 0;
    exp_repeats_max = 0;
    exp_duplicates = 0;
    exp_retracts = 0;
    exp_samples_min = 0;
    exp_samples_max = 0;
    exp_table_full = 0;
    foreach (env.frames[i]) begin
      gsb_frame f = env.frames[i];
      if (f.sent && f.desc_seen && f.role == int'(ROLE_TICK) && f.expected_good() && (near_reset(
              f
          ) || f.in_reset)) begin
        tick_cluster cl = new();
        cl.survivor = f;
        cl.members.push_back(f);
        cl.deadline  = (d64_of(f.sof_u) + env.active[f.gen].groups[f.group].age + 1) & 16'hFFFF;
        cl.uncertain = 1;
        clusters[ckey(f.group, f.key)].push_back(cl);
      end
      if (usable(env.frames[i], int'(ROLE_TICK))) begin
        if (!env.frames[i].expected_good()) exp_retracts++;
        else if (table_full_ids.exists(env.frames[i].id)) exp_table_full++;
        else ticks.push_back(env.frames[i]);
      end
      if (f.sent && f.desc_seen && f.role == int'(ROLE_ORDER) && f.expected_good())
        orders.push_back(f);
    end
    ticks.sort() with (item.sof_u);
    retire_times();
    orders.sort() with (item.retire_time);

    // Duplicate copies: the earliest live copy survives
    foreach (ticks[i]) begin
      gsb_frame t = ticks[i];
      string    k = ckey(t.group, t.key);
      int       fvg = env.active[t.gen].groups[t.group].fvg;
      bit       joined = 0;
      if (clusters.exists(k))
        foreach (clusters[k][c]) begin
          tick_cluster cl = clusters[k][c];
          if (cl.uncertain) continue;
          if (gen_is_older(cl.survivor.gen, fvg)) continue;
          if (deadline_passed(cl.deadline, t.sof_u)) continue;
          cl.members.push_back(t);
          exp_duplicates++;
          joined = 1;
          break;
        end
      if (!joined) begin
        tick_cluster cl = new();
        cl.survivor = t;
        cl.members.push_back(t);
        cl.deadline  = (d64_of(t.sof_u) + env.active[t.gen].groups[t.group].age + 1) & 16'hFFFF;
        cl.all_match = 0;
        clusters[k].push_back(cl);
      end
    end

    // Orders in the order their commits reach the table
    foreach (orders[i]) begin
      gsb_frame    o = orders[i];
      string       k = ckey(o.group, o.key);
      int          fvg = env.active[o.gen].groups[o.group].fvg;
      bit          all_match = env.active[o.gen].groups[o.group].all_match;
      order_exp    e = new();
      tick_cluster chosen = null;
      bit          doubt = 0;
      e.order = o;
      if (near_reset(o) || o.in_reset) begin
        // Around a port reset the order may or may not reach the table
        e.outcome = OUT_EITHER;
        if (clusters.exists(k))
          foreach (clusters[k][c]) begin
            e.alternatives.push_back(clusters[k][c]);
            if (!all_match) clusters[k][c].matched = 2;
          end
        exp_unmatched_max++;
        exp_repeats_max++;
        exp_samples_max++;
        orders_exp.push_back(e);
        order_by_id[o.id] = e;
        continue;
      end
      if (clusters.exists(k)) begin
        foreach (clusters[k][c]) begin
          tick_cluster cl = clusters[k][c];
          real         ts = cl.survivor.sof_u;
          bit          in_time = 0;
          bit          live = 0;
          bit          live_lo = 0;
          bit          live_hi = 0;
          if (gen_is_older(cl.survivor.gen, fvg)) continue;
          if (ts > o.sof_u + env.latency_tol) continue;
          live_lo = !deadline_passed(cl.deadline, o.sof_u - 4.0);
          live_hi = !deadline_passed(cl.deadline, o.sof_u + 4.0);
          if (!live_lo && !live_hi) continue;
          in_time = (o.sof_u - ts) >= ORDER_FREE_NS && !cl.uncertain;
          if (live_lo && live_hi && in_time && (chosen == null || ts < chosen.survivor.sof_u) &&
            !doubt) begin
            chosen = cl;
          end else begin
            e.alternatives.push_back(cl);
          end
        end
        // An uncertain cluster earlier than the chosen one makes the outcome free
        foreach (e.alternatives[a])
        if (chosen == null || e.alternatives[a].survivor.sof_u < chosen.survivor.sof_u) doubt = 1;
      end
      if (doubt) begin
        e.outcome = OUT_EITHER;
        if (chosen != null) e.alternatives.push_back(chosen);
        foreach (e.alternatives[a]) if (!all_match) e.alternatives[a].matched = 2;
        exp_unmatched_max++;
        exp_repeats_max++;
        exp_samples_max++;
      end else if (chosen == null) begin
        e.outcome = OUT_UNMATCHED;
        exp_unmatched_min++;
        exp_unmatched_max++;
      end else begin
        e.cluster = chosen;
        if (all_match) begin
          e.outcome = OUT_SAMPLE;
          chosen.matched = 1;
          exp_samples_min++;
          exp_samples_max++;
        end else if (chosen.matched == 0) begin
          e.outcome = OUT_SAMPLE;
          chosen.matched = 1;
          chosen.last_order = o;
          chosen.must_match = 1;
          exp_samples_min++;
          exp_samples_max++;
        end else if (chosen.matched == 1 && chosen.last_order != null &&
                   o.retire_time - chosen.last_order.retire_time < ORDER_FREE_NS + 50.0) begin
          // Competing first-match orders: either may take the sample
          order_exp prev = order_by_id[chosen.last_order.id];
          e.outcome = OUT_EITHER;
          e.alternatives.push_back(chosen);
          if (prev.outcome == OUT_SAMPLE) begin
            prev.outcome = OUT_EITHER;
            prev.alternatives.push_back(chosen);
            exp_samples_min--;
            exp_repeats_max++;
          end
          exp_repeats_max++;
          exp_samples_max++;
          chosen.last_order = o;
        end else if (chosen.matched == 1) begin
          e.outcome = OUT_REPEAT;
          exp_repeats_min++;
          exp_repeats_max++;
        end else begin
          e.outcome = OUT_EITHER;
          e.alternatives.push_back(chosen);
          exp_repeats_max++;
          exp_samples_max++;
          exp_unmatched_max++;
        end
      end
      orders_exp.push_back(e);
      order_by_id[o.id] = e;
    end
  endfunction

endclass
