// Crossing schedule as the timing generator presents it, driven by a unit testbench.
module sched_driver #(
    parameter int ORBIT = 24
) (
    input logic clk,
    input logic rst_n,
    output logic [3:0] phase,
    output logic phase_locked,
    output logic xing_valid,
    output logic [11:0] xing_bcid,
    output logic [11:0] xing_bcid_next,
    output logic [11:0] xing_bcid_next2,
    output logic blk_first,
    output logic blk_decided,
    output logic [6:0] blk_swap
);

  // REQUESTS FROM THE TEST
  bit want_phase_lock;
  bit want_xing_lock;
  bit want_relock;
  bit want_boundary;
  bit [6:0] want_swap;

  // HISTORY BY LOCAL CROSSING INDEX
  // xc counts phase-locked crossings and is never reset, so the index stays unique across resets.
  // The history keeps the values a crossing holds from phase 1 on.
  int xc = 0;
  int lock_xc = -1;
  bit h_valid[int];
  int h_bcid[int];
  int h_next[int];
  int h_next2[int];
  bit h_first[int];
  bit h_renumbered[int];  // a lock or re-lock crossing
  bit [6:0] h_swap[int];
  int swap_hold;
  int relock_count = 0;
  int boundary_count = 0;
  bit verbose = 0;
  bit unlocked_phase_stuck = 0;  // phase reads 0 before the lock instead of random values

  // The orbit pulse is read in phase 0, so a lock or re-lock shows from phase 1 of its crossing.
  bit renumber_pending = 0;

  // Host hold window: no shadow or table change from crossing ORBIT-4 to crossing 5
  function automatic bit host_hold();
    if (!xing_valid) return 0;
    return (xing_bcid >= ORBIT - 4) || (xing_bcid < 6);
  endfunction

  // Start of a crossing. The lock cycle itself is not a locked crossing, so its crossing cannot
  // lock the crossing counter.
  task automatic new_crossing(bit may_lock);
    int nb;
    int nn;
    int nn2;
    bit nv;
    bit nf;
    bit locking;
    bit relocking;
    nf = 0;
    locking = 0;
    relocking = 0;
    xc++;
    if (xing_valid) begin
      nv = 1;
      nb = (xing_bcid + 1) % ORBIT;
      if (want_relock && !blk_decided && nb != 0) begin
        want_relock = 0;
        relocking   = 1;
        relock_count++;
        if (verbose) $display("%m: re-lock at crossing index %0d", xc);
      end
    end else if (want_xing_lock && may_lock) begin
      want_xing_lock = 0;
      nv = 0;
      nb = $urandom_range(0, 4095);
      locking = 1;
    end else begin
      nv = 0;
      nb = $urandom_range(0, 4095);
    end
    if (!nv) begin
      nn  = $urandom_range(0, 4095);
      nn2 = $urandom_range(0, 4095);
    end else begin
      nn  = (nb + 1) % ORBIT;
      nn2 = (nb + 2) % ORBIT;
    end
    renumber_pending = locking || relocking;
    h_swap[xc] = 0;
    if (nv && nb == 0 && blk_decided) begin
      nf = 1;
      h_swap[xc] = blk_swap;
      boundary_count++;
      if (verbose) $display("%m: boundary at crossing index %0d, groups %b", xc, blk_swap);
      swap_hold = 6;
    end
    if (swap_hold > 0) swap_hold--;
    else if (!blk_decided) blk_swap <= 0;
    if (nv && nb == 0) blk_decided <= 0;
    xing_valid <= nv;
    xing_bcid <= nb;
    xing_bcid_next <= nn;
    xing_bcid_next2 <= nn2;
    blk_first <= nf;
    h_valid[xc] = nv || renumber_pending;
    h_bcid[xc] = renumber_pending ? 0 : nb;
    h_next[xc] = renumber_pending ? 1 % ORBIT : nn;
    h_next2[xc] = renumber_pending ? 2 % ORBIT : nn2;
    h_first[xc] = nf;
    h_renumbered[xc] = renumber_pending;
  endtask

  // Phase 1 of a lock or re-lock crossing
  task automatic renumber();
    renumber_pending = 0;
    xing_valid <= 1;
    xing_bcid <= 0;
    xing_bcid_next <= 1 % ORBIT;
    xing_bcid_next2 <= 2 % ORBIT;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_locked <= 0;
      phase <= unlocked_phase_stuck ? 4'd0 : 4'($urandom_range(0, 15));
      xing_valid <= 0;
      xing_bcid <= $urandom_range(0, 4095);
      xing_bcid_next <= $urandom_range(0, 4095);
      xing_bcid_next2 <= $urandom_range(0, 4095);
      blk_first <= 0;
      blk_decided <= 0;
      blk_swap <= 0;
      swap_hold = 0;
      lock_xc = -1;
      renumber_pending = 0;
      want_phase_lock = 0;
      want_xing_lock = 0;
      want_relock = 0;
      want_boundary = 0;
    end else if (!phase_locked) begin
      // the first strobe is phase 0 of a crossing that shows as locked from phase 1
      if (want_phase_lock) begin
        want_phase_lock = 0;
        phase_locked <= 1;
        phase <= 1;
        new_crossing(0);
        lock_xc = xc;
      end else begin
        phase <= unlocked_phase_stuck ? 4'd0 : 4'($urandom_range(0, 15));
        xing_bcid_next <= $urandom_range(0, 4095);
        xing_bcid_next2 <= $urandom_range(0, 4095);
      end
    end else if (phase == 9) begin
      phase <= 0;
      new_crossing(1);
    end else begin
      phase <= phase + 1;
      if (phase == 0 && renumber_pending) begin
        renumber();
      end else if (phase == 0 && xing_valid && xing_bcid == ORBIT - 3 && want_boundary) begin
        want_boundary = 0;
        blk_decided <= 1;
        blk_swap <= want_swap;
      end
    end
  end

  // Local crossing index of the current cycle, valid while phase-locked
  function automatic int cur_xc();
    return xc;
  endfunction

endmodule
