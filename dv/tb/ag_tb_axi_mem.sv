module ag_tb_axi_mem
  import ag_pkg::*;
  import ag_tb_pkg::*;
#(
  parameter int unsigned Dir = 0  // direction whose requests this memory serves
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         awvalid_i,
  output logic         awready_o,
  input  logic [7:0]   awid_i,
  input  logic [63:0]  awaddr_i,
  input  logic [7:0]   awlen_i,
  input  logic [2:0]   awsize_i,
  input  logic [1:0]   awburst_i,
  input  logic         awlock_i,
  input  logic [3:0]   awcache_i,
  input  logic [2:0]   awprot_i,
  input  logic [3:0]   awqos_i,
  input  logic [3:0]   awregion_i,
  input  logic         wvalid_i,
  output logic         wready_o,
  input  logic [511:0] wdata_i,
  input  logic [63:0]  wstrb_i,
  input  logic         wlast_i,
  output logic         bvalid_o,
  input  logic         bready_i,
  output logic [7:0]   bid_o,
  output logic [1:0]   bresp_o,
  input  logic         arvalid_i,
  output logic         arready_o,
  input  logic [7:0]   arid_i,
  input  logic [63:0]  araddr_i,
  input  logic [7:0]   arlen_i,
  input  logic [2:0]   arsize_i,
  input  logic [1:0]   arburst_i,
  input  logic         arlock_i,
  input  logic [3:0]   arcache_i,
  input  logic [2:0]   arprot_i,
  input  logic [3:0]   arqos_i,
  input  logic [3:0]   arregion_i,
  output logic         rvalid_o,
  input  logic         rready_i,
  output logic [7:0]   rid_o,
  output logic [511:0] rdata_o,
  output logic [1:0]   rresp_o,
  output logic         rlast_o
);

  typedef struct {
    logic [7:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    int unsigned beat;
    longint unsigned due;
  } job_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } wbeat_t;

  // KNOBS
  int unsigned aw_ready_pct;
  int unsigned w_ready_pct;
  int unsigned ar_ready_pct;
  int unsigned r_valid_pct;
  int unsigned b_valid_pct;
  bit hold_aw;                    // AWREADY low whatever the percentage
  bit early_w;                    // take W with no AW taken yet
  int unsigned delay_min;         // cycles from request to first response
  int unsigned delay_max;
  bit reorder;                    // answer IDs out of order
  int unsigned interleave_pct;    // chance to switch reads between beats

  // FIGURES
  int unsigned aw_taken;
  int unsigned ar_taken;
  int unsigned w_taken;
  int unsigned w_early;           // W beats taken while their AW was not yet taken
  int unsigned b_given;
  int unsigned r_given;
  int unsigned open_max;

  tb_axi_image image;
  longint unsigned now;
  bit armed;

  job_t aw_jobs[$];               // AWs taken, W not yet complete
  wbeat_t w_beats[$];             // W beats taken, not yet paired
  job_t b_jobs[$];
  job_t r_jobs[$];
  int r_current;                  // read job being answered, -1 when free

  // manager port rules
  int unsigned aw_shown;          // AWs that have appeared on AWVALID
  int unsigned w_bursts_shown;    // bursts whose WLAST beat has appeared on WVALID
  longint unsigned aw_first_seen[$];
  bit aw_held;
  bit w_held;
  bit ar_held;
  logic [100:0] aw_last;
  logic [576:0] w_last;
  logic [100:0] ar_last;
  bit aw_new;

  initial begin
    aw_ready_pct = 100;
    w_ready_pct = 100;
    ar_ready_pct = 100;
    r_valid_pct = 100;
    b_valid_pct = 100;
    hold_aw = 0;
    early_w = 0;
    delay_min = 2;
    delay_max = 40;
    reorder = 1;
    interleave_pct = 20;
    aw_taken = 0;
    ar_taken = 0;
    w_taken = 0;
    w_early = 0;
    b_given = 0;
    r_given = 0;
    open_max = 0;
    image = new();
    now = 0;
    armed = 0;
    r_current = -1;
    aw_shown = 0;
    w_bursts_shown = 0;
    aw_held = 0;
    w_held = 0;
    ar_held = 0;
    aw_new = 1;
    aw_last = '0;
    w_last = '0;
    ar_last = '0;
    awready_o = 1'b0;
    wready_o = 1'b0;
    arready_o = 1'b0;
    bvalid_o = 1'b0;
    bid_o = '0;
    bresp_o = '0;
    rvalid_o = 1'b0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 1'b0;
  end

  function automatic logic [511:0] random_data();
    logic [511:0] data;
    for (int i = 0; i < 16; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  function automatic longint unsigned due_time();
    int unsigned spread;
    int unsigned wait_cycles;
    spread = delay_max - delay_min + 1;
    wait_cycles = delay_min + $urandom % spread;
    return now + 64'(wait_cycles);
  endfunction

  // The oldest job of each ID is eligible once due. Without reordering only the oldest of all is.
  function automatic int pick(ref job_t jobs[$]);
    int eligible[$];
    bit seen[256];
    for (int i = 0; i < 256; i++) seen[i] = 0;
    foreach (jobs[k]) begin
      if (!seen[jobs[k].id] && jobs[k].due <= now) eligible.push_back(k);
      seen[jobs[k].id] = 1;
      if (!reorder) break;
    end
    if (eligible.size() == 0) return -1;
    return eligible[$urandom % eligible.size()];
  endfunction

  function automatic void store_burst(input job_t aw, input wbeat_t beats[$]);
    logic [63:0] lanes;
    logic [63:0] at;
    if (beats.size() != int'(aw.len) + 1)
      tb_error($sformatf("%s axi memory: write id=%02h len=%0d paired with a W burst of %0d beats", dir_name(Dir),
                         aw.id, aw.len, beats.size()));
    if (axi_mem_resp(aw.addr) != AxiOkay && !aw.lock) return;
    foreach (beats[b]) begin
      if (b > int'(aw.len)) break;
      lanes = axi_beat_lanes(aw.addr, aw.size, aw.len, aw.burst, b);
      if ((beats[b].strb & ~lanes) != '0)
        tb_error($sformatf("%s axi memory: WSTRB %016h outside the lanes %016h of beat %0d, id=%02h addr=%016h",
                           dir_name(Dir), beats[b].strb, lanes, b, aw.id, aw.addr));
      at = axi_beat_addr(aw.addr, aw.size, aw.len, aw.burst, b) & ~64'd63;
      for (int l = 0; l < 64; l++)
        if (beats[b].strb[l] && lanes[l]) image.put(at + 64'(l), beats[b].data[8*l+:8]);
    end
  endfunction

  function automatic void drop_all();
    aw_jobs.delete();
    w_beats.delete();
    b_jobs.delete();
    r_jobs.delete();
    aw_first_seen.delete();
    r_current = -1;
    aw_shown = 0;
    w_bursts_shown = 0;
    aw_held = 0;
    w_held = 0;
    ar_held = 0;
    aw_new = 1;
  endfunction

  function automatic bit quiet();
    return aw_jobs.size() == 0 && w_beats.size() == 0 && b_jobs.size() == 0 && r_jobs.size() == 0 && !bvalid_o &&
           !rvalid_o;
  endfunction

  always @(posedge clk_i) begin
    job_t job;
    wbeat_t beat;
    wbeat_t burst[$];
    int k;
    logic [63:0] lanes;
    logic [63:0] at;
    logic [511:0] data;
    now++;

    if (!rst_ni) begin
      armed = 1;
      drop_all();
      bvalid_o <= 1'b0;
      rvalid_o <= 1'b0;
    end else if (armed) begin
      // REQUEST STABILITY
      if (aw_held && (awvalid_i !== 1'b1 || {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i,
                                              awprot_i, awqos_i, awregion_i} !== aw_last[100:0]))
        tb_error($sformatf("%s axi memory: AWVALID or AW payload changed before AWREADY", dir_name(Dir)));
      if (w_held && (wvalid_i !== 1'b1 || {wdata_i, wstrb_i, wlast_i} !== w_last))
        tb_error($sformatf("%s axi memory: WVALID or W payload changed before WREADY", dir_name(Dir)));
      if (ar_held && (arvalid_i !== 1'b1 || {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i,
                                              arprot_i, arqos_i, arregion_i} !== ar_last[100:0]))
        tb_error($sformatf("%s axi memory: ARVALID or AR payload changed before ARREADY", dir_name(Dir)));

      // AW SHOWN
      if (awvalid_i === 1'b1 && aw_new) begin
        aw_shown++;
        aw_first_seen.push_back(now);
        axi_model.mgr_aw(Dir, awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i, awprot_i,
                         awqos_i, awregion_i);
        if (aw_shown - w_bursts_shown > AxiMaxOpenBursts)
          tb_error($sformatf("%s axi memory: %0d bursts with AW shown and W still owed, at most %0d", dir_name(Dir),
                             aw_shown - w_bursts_shown, AxiMaxOpenBursts));
        if (aw_shown - w_bursts_shown > open_max) open_max = aw_shown - w_bursts_shown;
      end

      // W SHOWN: never ahead of its AW, at the earliest the cycle after that AW first appeared
      if (wvalid_i === 1'b1 && !w_held) begin
        if (w_bursts_shown >= aw_shown)
          tb_error($sformatf("%s axi memory: W beat shown before the AW of its burst", dir_name(Dir)));
        else if (aw_first_seen[w_bursts_shown] >= now)
          tb_error($sformatf("%s axi memory: W beat shown in the cycle its AW first appeared", dir_name(Dir)));
      end

      // AR SHOWN
      if (arvalid_i === 1'b1 && !ar_held)
        axi_model.mgr_ar(Dir, arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i, arprot_i,
                         arqos_i, arregion_i);

      // HANDSHAKES
      if (awvalid_i === 1'b1 && awready_o) begin
        job.id = awid_i;
        job.addr = awaddr_i;
        job.len = awlen_i;
        job.size = awsize_i;
        job.burst = awburst_i;
        job.lock = awlock_i;
        job.beat = 0;
        job.due = 0;
        aw_jobs.push_back(job);
        aw_taken++;
      end
      aw_new = !(awvalid_i === 1'b1 && !awready_o);

      if (wvalid_i === 1'b1 && wready_o) begin
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        if (aw_jobs.size() == 0) w_early++;
        w_beats.push_back(beat);
        w_taken++;
        axi_model.mgr_w(Dir, wdata_i, wstrb_i, wlast_i);
      end
      if (wvalid_i === 1'b1 && !w_held && wlast_i === 1'b1) w_bursts_shown++;

      if (arvalid_i === 1'b1 && arready_o) begin
        job.id = arid_i;
        job.addr = araddr_i;
        job.len = arlen_i;
        job.size = arsize_i;
        job.burst = arburst_i;
        job.lock = arlock_i;
        job.beat = 0;
        job.due = due_time();
        r_jobs.push_back(job);
        ar_taken++;
      end

      if (bvalid_o && bready_i) b_given++;
      if (rvalid_o && rready_i) r_given++;

      aw_held = awvalid_i === 1'b1 && !awready_o;
      w_held = wvalid_i === 1'b1 && !wready_o;
      ar_held = arvalid_i === 1'b1 && !arready_o;
      aw_last[100:0] = {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i, awprot_i, awqos_i,
                        awregion_i};
      w_last = {wdata_i, wstrb_i, wlast_i};
      ar_last[100:0] = {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i, arprot_i, arqos_i,
                        arregion_i};

      // PAIR W BURSTS WITH THEIR AW, IN ORDER
      while (aw_jobs.size() != 0) begin
        k = -1;
        foreach (w_beats[i])
          if (w_beats[i].last) begin
            k = i;
            break;
          end
        if (k < 0) break;
        burst.delete();
        for (int i = 0; i <= k; i++) burst.push_back(w_beats.pop_front());
        job = aw_jobs.pop_front();
        store_burst(job, burst);
        job.due = due_time();
        b_jobs.push_back(job);
      end

      // B
      if (!bvalid_o || bready_i) begin
        k = ($urandom % 100 < b_valid_pct) ? pick(b_jobs) : -1;
        if (k >= 0) begin
          bvalid_o <= 1'b1;
          bid_o <= b_jobs[k].id;
          bresp_o <= b_jobs[k].lock ? AxiOkay : axi_mem_resp(b_jobs[k].addr);
          b_jobs.delete(k);
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      // R: reads of one ID in order, IDs interleaved beat by beat at random
      if (!rvalid_o || rready_i) begin
        if (r_current >= 0 && $urandom % 100 < interleave_pct) r_current = -1;
        if (r_current < 0) r_current = pick(r_jobs);
        if (r_current >= 0 && $urandom % 100 < r_valid_pct) begin
          job = r_jobs[r_current];
          lanes = axi_beat_lanes(job.addr, job.size, job.len, job.burst, job.beat);
          at = axi_beat_addr(job.addr, job.size, job.len, job.burst, job.beat) & ~64'd63;
          data = random_data();
          for (int l = 0; l < 64; l++) if (lanes[l]) data[8*l+:8] = image.get(at + 64'(l));
          rvalid_o <= 1'b1;
          rid_o <= job.id;
          rdata_o <= data;
          rresp_o <= job.lock ? AxiOkay : axi_mem_resp(job.addr);
          rlast_o <= job.beat == int'(job.len);
          if (job.beat == int'(job.len)) begin
            r_jobs.delete(r_current);
            r_current = -1;
          end else begin
            r_jobs[r_current].beat++;
          end
        end else begin
          rvalid_o <= 1'b0;
        end
      end
    end

    // READY
    awready_o <= !hold_aw && ($urandom % 100 < aw_ready_pct);
    wready_o <= (early_w || aw_jobs.size() != 0) && ($urandom % 100 < w_ready_pct);
    arready_o <= $urandom % 100 < ar_ready_pct;
  end

endmodule
