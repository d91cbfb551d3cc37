// Event pipeline issue

module frb_cc_pipe_issue
  import frb_cc_pkg::*;
  import frb_cc_pipe_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 init_done,
    input  logic                 tick_pipe_valid,
    input  logic [ FLOW_W-1:0]   tick_pipe_flow,
    input  logic                 tick_refresh,
    input  logic [  FLOWS-1:0]   sched_enabled,
    input  logic                 tick_lock_valid,
    input  logic [ FLOW_W-1:0]   tick_lock_flow,
    input  logic [  FLOWS-1:0]   active,
    input  logic                 regs_pipe_access_valid,
    input  logic [ FLOW_W-1:0]   access_flow,
    input  logic                 access_enable,
    input  logic                 access_open,
    input  logic                 doorbell_pipe_valid,
    input  logic [ FLOW_W-1:0]   doorbell_flow,
    input  logic [  FLOWS-1:0]   doorbell_pending,
    input  logic                 sched_pipe_attempt_valid,
    input  logic [ FLOW_W-1:0]   sched_pipe_attempt_flow,
    input  logic                 grant_pipe_credit,
    input  logic [PATHS_W-1:0]   tick_paths,
    output logic                 tick_take,
    output logic                 age_take,
    output logic                 access_take,
    output logic                 pipe_doorbell_ready,
    output logic                 pipe_sched_attempt_ready,
    output logic                 own_slot,
    output logic                 tick_running,
    output logic                 take_s0,
    output ctl_t                 ctl_s0,
    output logic [  FLOWS-1:0]   take_flows
);

  // A tick's refresh pass reads the row once its last path is written
  localparam int REFRESH_GAP = WRITE_STAGE;
  localparam int COUNT_W = 4;

  // An enable's four slots must end before a tick that its lock announces
  localparam int LOCK_AGE_MAX = TICK_LEAD - PATHS;
  localparam int LOCK_W = $clog2(TICK_LEAD + 2);

  logic                 tick_running_q;
  logic                 tick_age_q;
  logic [COUNT_W-1:0]   tick_count_q;
  logic [ FLOW_W-1:0]   tick_flow_q;
  logic                 enable_running_q;
  logic [ PATH_W-1:0]   enable_count_q;
  logic [ FLOW_W-1:0]   enable_flow_q;
  logic [ LOCK_W-1:0]   lock_age_q;
  logic                 tick_own;
  logic                 refresh_slot;
  logic                 doorbell_refresh;
  logic                 enable_room;
  logic [COUNT_W-1:0]   refresh_count;
  ctl_t                 own_ctl;
  logic                 doorbell_free;
  logic                 slot_free;
  logic                 doorbell_slot;
  logic                 doorbell_take;
  logic                 attempt_take;
  logic                 turn_doorbell_q;
  logic                 doorbell_held_q;
  logic                 doorbell_turn;
  logic                 refresh_settled;

  // A flow is free when it is outside the pipeline and not locked for its tick
  function automatic logic flow_free(input logic [FLOW_W-1:0] flow, input logic [FLOWS-1:0] held,
                                     input logic lock_valid, input logic [FLOW_W-1:0] lock_flow);
    return !held[flow] && !(lock_valid && (lock_flow == flow));
  endfunction

  // Take the tick of an enabled flow in its own cycle
  assign tick_take = tick_pipe_valid && sched_enabled[tick_pipe_flow];

  // Take the tick of a disabled flow that is due for an age refresh in its
  // cycle too, unless an enable of the flow holds it or the rows are still
  // being cleared
  assign age_take = tick_pipe_valid && tick_refresh && init_done &&
      !sched_enabled[tick_pipe_flow] && !active[tick_pipe_flow];

  // Mark the slots that a running tick or enable owns, which are a tick's
  // paths one a cycle, its refresh pass and an enable's four paths
  assign refresh_count = COUNT_W'(tick_paths) + COUNT_W'(REFRESH_GAP);
  assign refresh_slot = tick_running_q && !tick_age_q && (tick_count_q == refresh_count);
  assign tick_own = tick_running_q && (tick_age_q || (tick_count_q == COUNT_W'(1)) ||
      ((tick_count_q == COUNT_W'(2)) && (tick_paths > PATHS_W'(2))) ||
      ((tick_count_q == COUNT_W'(3)) && (tick_paths > PATHS_W'(3))) ||
      (tick_count_q == refresh_count));

  // Apply the head doorbell in the refresh pass when it is of the tick's
  // flow. It waited for the lock and the tick's paths, and would otherwise
  // wait for the refresh pass's write-back too. The refresh pass reads the
  // rows like a doorbell pass, so adding the bytes is all it takes.
  assign doorbell_refresh = refresh_slot && !enable_running_q && doorbell_pipe_valid &&
      (doorbell_flow == tick_flow_q);

  // Doorbell and refresh passes bypass the scheduler's pending check, so they
  // may decide a grant only when the queue holds no doorbell of their flow
  // that they leave unapplied. A pass that takes the head takes every
  // doorbell of its flow with it, and a refresh pass that takes none must
  // find none queued.
  assign refresh_settled = doorbell_refresh || !doorbell_pending[tick_flow_q];

  always_comb begin
    own_slot = tick_own || enable_running_q;
    own_ctl  = '{
        kind: tick_age_q ? PASS_AGE : PASS_TICK,
        flow: tick_flow_q,
        sub: tick_count_q[PATH_W-1:0],
        doorbell: 1'b0,
        reserved: 1'b0,
        settled: 1'b0
    };
    if (enable_running_q) begin
      own_ctl = '{
          kind: PASS_ENABLE,
          flow: enable_flow_q,
          sub: enable_count_q,
          doorbell: 1'b0,
          reserved: 1'b0,
          settled: 1'b0
      };
    end else if (refresh_slot) begin
      own_ctl = '{
          kind: PASS_REFRESH,
          flow: tick_flow_q,
          sub: '0,
          doorbell: doorbell_refresh,
          reserved: grant_pipe_credit,
          settled: refresh_settled
      };
    end
  end

  assign tick_running = tick_running_q && !tick_age_q;

  // Count the cycles since the tick lock rose. The lock lasts TICK_LEAD + 1
  // cycles, so the count needs no ceiling.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_age_q <= '0;
    end else if (!tick_lock_valid) begin
      lock_age_q <= '0;
    end else begin
      lock_age_q <= lock_age_q + 1'b1;
    end
  end

  // An enable's four slots must meet no slot of a running tick and no new
  // tick. A running tick leaves room between its last path and its refresh
  // pass, and a lock that rose at most LOCK_AGE_MAX cycles ago announces a
  // tick after the enable's last slot.
  assign enable_room = !enable_running_q &&
      (!tick_running_q || (!tick_age_q && (tick_count_q >= COUNT_W'(2)) &&
                           (tick_count_q >= COUNT_W'(tick_paths)) &&
                           (tick_count_q + COUNT_W'(PATHS) <= refresh_count))) &&
      (!tick_lock_valid || (lock_age_q <= LOCK_W'(LOCK_AGE_MAX)));

  // Register accesses wait for the clearing after reset
  assign access_take = regs_pipe_access_valid && init_done && !tick_take && !age_take &&
      !own_slot && !access_open &&
      flow_free(access_flow, active, tick_lock_valid, tick_lock_flow) &&
      (!access_enable || enable_room);

  // Doorbells and grant attempts take turns. A doorbell whose flow was held
  // in the last cycle gives up its turn, so that the attempt's ready comes
  // from flops and not from the interlock lookup of the doorbell's flow. A
  // doorbell that enters without a grant credit keeps the turn, because
  // attempts wait for credits, and a flow whose doorbells stay queued is
  // granted only from doorbell passes.
  assign slot_free = init_done && !tick_take && !age_take && !own_slot && !access_take;
  assign doorbell_free = flow_free(doorbell_flow, active, tick_lock_valid, tick_lock_flow);
  assign doorbell_turn = turn_doorbell_q && !doorbell_held_q;
  assign doorbell_slot = slot_free && doorbell_free && (doorbell_turn || !sched_pipe_attempt_valid);
  assign pipe_doorbell_ready = doorbell_slot || doorbell_refresh;
  assign pipe_sched_attempt_ready = slot_free && !(doorbell_pipe_valid && doorbell_turn);
  assign doorbell_take = doorbell_pipe_valid && doorbell_slot;
  assign attempt_take = sched_pipe_attempt_valid && pipe_sched_attempt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_doorbell_q <= 1'b0;
      doorbell_held_q <= 1'b0;
    end else begin
      doorbell_held_q <= doorbell_pipe_valid && !doorbell_free;
      if (doorbell_take && grant_pipe_credit) begin
        turn_doorbell_q <= 1'b0;
      end else if (attempt_take) begin
        turn_doorbell_q <= 1'b1;
      end
    end
  end

  // Pick the event of this cycle
  always_comb begin
    take_s0 = 1'b1;
    ctl_s0  = '{
        kind: PASS_TICK,
        flow: tick_pipe_flow,
        sub: '0,
        doorbell: 1'b0,
        reserved: 1'b0,
        settled: 1'b0
    };
    if (tick_take) begin
      ctl_s0 = '{
          kind: PASS_TICK,
          flow: tick_pipe_flow,
          sub: '0,
          doorbell: 1'b0,
          reserved: 1'b0,
          settled: 1'b0
      };
    end else if (age_take) begin
      ctl_s0 = '{
          kind: PASS_AGE,
          flow: tick_pipe_flow,
          sub: '0,
          doorbell: 1'b0,
          reserved: 1'b0,
          settled: 1'b0
      };
    end else if (own_slot) begin
      ctl_s0 = own_ctl;
    end else if (access_take) begin
      ctl_s0 = '{
          kind: access_enable ? PASS_ENABLE : PASS_ACCESS,
          flow: access_flow,
          sub: '0,
          doorbell: 1'b0,
          reserved: 1'b0,
          settled: 1'b0
      };
    end else if (doorbell_take) begin
      ctl_s0 = '{
          kind: PASS_DOORBELL,
          flow: doorbell_flow,
          sub: '0,
          doorbell: 1'b1,
          reserved: grant_pipe_credit,
          settled: 1'b1
      };
    end else if (attempt_take) begin
      ctl_s0 = '{
          kind: PASS_ATTEMPT,
          flow: sched_pipe_attempt_flow,
          sub: '0,
          doorbell: 1'b0,
          reserved: 1'b1,
          settled: 1'b1
      };
    end else begin
      take_s0 = 1'b0;
    end
  end

  // Decode each source's flow beside the choice, so that the choice only
  // gates the decoded flows on their way to the interlock flops. The takes
  // exclude one another, and a tick never meets an owned slot.
  always_comb begin
    take_flows = '0;
    for (int f = 0; f < FLOWS; f++) begin
      if (((tick_take || age_take) && (tick_pipe_flow == FLOW_W'(f))) ||
          (own_slot && (own_ctl.flow == FLOW_W'(f))) ||
          (access_take && (access_flow == FLOW_W'(f))) ||
          (doorbell_take && (doorbell_flow == FLOW_W'(f))) ||
          (attempt_take && (sched_pipe_attempt_flow == FLOW_W'(f)))) begin
        take_flows[f] = 1'b1;
      end
    end
  end

  // Step the tick's slots from its head to its refresh pass, or an age
  // refresh's slots over the four paths
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_running_q <= 1'b0;
      tick_age_q     <= 1'b0;
      tick_count_q   <= '0;
      tick_flow_q    <= '0;
    end else if (tick_take || age_take) begin
      tick_running_q <= 1'b1;
      tick_age_q     <= age_take;
      tick_count_q   <= COUNT_W'(1);
      tick_flow_q    <= tick_pipe_flow;
    end else if (tick_running_q) begin
      tick_count_q <= tick_count_q + 1'b1;
      if (tick_age_q ? (tick_count_q == COUNT_W'(PATHS - 1)) :
                       (tick_count_q == refresh_count)) begin
        tick_running_q <= 1'b0;
      end
    end
  end

  // Step the enable's slots over its four paths
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_running_q <= 1'b0;
      enable_count_q   <= '0;
      enable_flow_q    <= '0;
    end else if (access_take && access_enable) begin
      enable_running_q <= 1'b1;
      enable_count_q   <= PATH_W'(1);
      enable_flow_q    <= access_flow;
    end else if (enable_running_q) begin
      enable_count_q <= enable_count_q + 1'b1;
      if (enable_count_q == PATH_W'(PATHS - 1)) begin
        enable_running_q <= 1'b0;
      end
    end
  end

  if (LOCK_AGE_MAX < 0) begin : g_lock_check
    $error("frb_cc_pipe_issue needs a tick lock at least as long as an enable");
  end

endmodule
