// ============================================================================
// yws_stack.sv : per-warp reconvergence stack and control events
// ============================================================================

module yws_stack
  import yws_pkg::*;
#(
    parameter  int NUM_SCHED = 1,
    localparam int LW        = NUM_WARPS / NUM_SCHED
) (
    input logic clk,
    input logic rst_n,

    // Launch
    input logic  wc_rs_launch_valid_x,
    input warp_t wc_rs_launch_warp_x,
    input mask_t wc_rs_launch_mask_x,

    // EXIT and unconditional BRA at issue
    input  logic        sch_rs_event_valid_i,
    output logic        rs_sch_event_ready_i,
    input  ctrl_event_t sch_rs_event_i,

    // Conditional BRA from the branch resolver
    input  logic    oc_rs_branch_valid_d,
    output logic    rs_oc_branch_ready_d,
    input  branch_t oc_rs_branch_d,

    // Reconvergence pops
    input  logic  [LW-1:0] sch_rs_pop_request_i,
    output logic           rs_sch_pop_grant_valid_i,
    output warp_t          rs_sch_pop_grant_warp_i,

    // Event complete
    output logic  rs_sch_done_valid_x,
    output warp_t rs_sch_done_warp_x,

    // Redirect
    output logic  rs_ib_redirect_valid_x,
    output warp_t rs_ib_redirect_warp_x,
    output pc_t   rs_ib_redirect_pc_x,

    // Current context
    output mask_t [LW-1:0] rs_sch_mask_i,
    output pc_t   [LW-1:0] rs_sch_rpc_i,

    // Warp finished or stack overflow
    output logic   rs_wc_finish_valid_x,
    output fault_t rs_wc_finish_x
);

  // ==========================================================================
  // Types
  // ==========================================================================

  localparam int LOCAL_W = (LW > 1) ? $clog2(LW) : 1;
  localparam int INDEX_W = $clog2(STACK_DEPTH);
  localparam int RAM_TILE = 256;

  // The RAM is rounded up to whole macro tiles. Words at and above
  // LW*STACK_DEPTH are never addressed.
  localparam int RAM_DEPTH = ((LW * STACK_DEPTH + RAM_TILE - 1) / RAM_TILE) * RAM_TILE;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);

  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [LOCAL_W-1:0] local_t;

  typedef struct packed {
    pc_t   pc;
    pc_t   rpc;
    mask_t mask;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  localparam depth_t DEPTH_MAX = depth_t'(STACK_DEPTH);

  typedef enum logic [1:0] {
    KIND_BRANCH = 2'd0,
    KIND_JUMP   = 2'd1,
    KIND_EXIT   = 2'd2,
    KIND_POP    = 2'd3
  } kind_e;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_DECIDE = 3'd1,
    ST_PATH   = 3'd2,
    ST_MERGE  = 3'd3,
    ST_POP    = 3'd4
  } state_e;

  // Event under way
  typedef struct packed {
    kind_e kind;
    warp_t warp;
    pc_t   pc;
    pc_t   pc_next;
    pc_t   target;
    pc_t   rpc;
    mask_t taken;
    mask_t not_taken;
    logic  taken_none;
    logic  not_taken_none;
    logic  need_r;
    logic  need_p;
    logic  target_is_r;
  } op_t;

  // ==========================================================================
  // State
  // ==========================================================================

  // Per-warp context
  mask_t       [LW-1:0] ctx_mask_q;
  pc_t         [LW-1:0] ctx_rpc_q;
  depth_t      [LW-1:0] ctx_depth_q;
  mask_t       [LW-1:0] exited_q;
  mask_t       [LW-1:0] launch_mask_q;

  // Issue-event register
  logic                 event_full_q;
  ctrl_event_t          event_q;

  // Engine
  state_e               state_q;
  state_e               state_d;
  op_t                  op_q;
  op_t                  op_d;
  depth_t               work_depth_q;
  depth_t               work_depth_d;
  mask_t                work_exited_q;
  mask_t                work_exited_d;
  logic                 work_en;

  // Pop round robin
  logic        [LW-1:0] rr_above_q;

  // ==========================================================================
  // Event selection
  // ==========================================================================

  logic                 engine_idle;
  logic                 take_branch;
  logic                 take_event;
  logic                 take_pop;
  logic                 take_any;

  assign engine_idle = rst_n && (state_q == ST_IDLE);
  assign take_branch = engine_idle && oc_rs_branch_valid_d;
  assign take_event = engine_idle && !oc_rs_branch_valid_d && event_full_q;
  assign take_pop    = engine_idle && !oc_rs_branch_valid_d && !event_full_q &&
                       (|sch_rs_pop_request_i);
  assign take_any = take_branch || take_event || take_pop;

  // Issue-event register
  logic event_load;
  logic event_full_en;
  logic event_full_d;

  assign event_load    = sch_rs_event_valid_i && rs_sch_event_ready_i;
  assign event_full_en = event_load || take_event;
  assign event_full_d  = event_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_full_q <= 1'b0;
    end else if (event_full_en) begin
      event_full_q <= event_full_d;
    end
  end

  always_ff @(posedge clk) begin
    if (event_load) begin
      event_q <= sch_rs_event_i;
    end
  end

  // Pop requests, first requester above the last grant
  logic  [LW-1:0] pop_above;
  logic  [LW-1:0] pop_pick;
  logic  [LW-1:0] pop_grant;
  logic  [LW-1:0] rr_above_d;
  warp_t          pop_grant_warp;

  assign pop_above = sch_rs_pop_request_i & rr_above_q;
  assign pop_pick  = (|pop_above) ? pop_above : sch_rs_pop_request_i;

  always_comb begin
    logic seen;
    seen           = 1'b0;
    pop_grant      = '0;
    pop_grant_warp = '0;
    for (int w = 0; w < LW; w++) begin
      pop_grant[w] = pop_pick[w] && !seen;
      seen         = seen || pop_pick[w];
      if (pop_grant[w]) begin
        pop_grant_warp = pop_grant_warp | warp_t'(w);
      end
    end
  end

  always_comb begin
    logic below;
    below      = 1'b0;
    rr_above_d = '0;
    for (int w = 0; w < LW; w++) begin
      rr_above_d[w] = below;
      below         = below || pop_grant[w];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_above_q <= '0;
    end else if (take_pop) begin
      rr_above_q <= rr_above_d;
    end
  end

  // ==========================================================================
  // Branch decode
  // ==========================================================================

  // Done on the resolver register ahead of the take, so that the decide
  // step starts from flops.
  local_t branch_local;
  pc_t    branch_pc_next;
  pc_t    branch_rpc_cur;
  mask_t  branch_not_taken;

  assign branch_local     = oc_rs_branch_d.warp[LOCAL_W-1:0];
  assign branch_pc_next   = oc_rs_branch_d.pc + pc_t'(1);
  assign branch_rpc_cur   = ctx_rpc_q[branch_local];
  assign branch_not_taken = oc_rs_branch_d.active & ~oc_rs_branch_d.taken;

  // ==========================================================================
  // Event register
  // ==========================================================================

  always_comb begin
    op_d = '0;
    if (take_branch) begin
      op_d.kind = KIND_BRANCH;
      op_d.warp = oc_rs_branch_d.warp;
      op_d.pc = oc_rs_branch_d.pc;
      op_d.pc_next = branch_pc_next;
      op_d.target = oc_rs_branch_d.target;
      op_d.rpc = oc_rs_branch_d.rpc;
      op_d.taken = oc_rs_branch_d.taken;
      op_d.not_taken = branch_not_taken;
      op_d.taken_none = (oc_rs_branch_d.taken == '0);
      op_d.not_taken_none = (branch_not_taken == '0);
      op_d.need_r = (oc_rs_branch_d.rpc != branch_rpc_cur);
      op_d.need_p         = (branch_pc_next != oc_rs_branch_d.rpc) &&
                            (oc_rs_branch_d.target != oc_rs_branch_d.rpc);
      op_d.target_is_r = (oc_rs_branch_d.target == oc_rs_branch_d.rpc);
    end else if (take_event) begin
      op_d.kind   = event_q.is_exit ? KIND_EXIT : KIND_JUMP;
      op_d.warp   = event_q.warp;
      op_d.pc     = event_q.pc;
      op_d.target = event_q.target;
    end else begin
      op_d.kind = KIND_POP;
      op_d.warp = pop_grant_warp;
    end
  end

  always_ff @(posedge clk) begin
    if (take_any) begin
      op_q <= op_d;
    end
  end

  // ==========================================================================
  // Context of the warp under way
  // ==========================================================================

  local_t op_local;
  mask_t  cur_mask;
  pc_t    cur_rpc;
  depth_t cur_depth;
  mask_t  cur_exited;
  mask_t  cur_launch;
  mask_t  exit_exited;
  logic   exit_finish;

  assign op_local    = op_q.warp[LOCAL_W-1:0];
  assign cur_mask    = ctx_mask_q[op_local];
  assign cur_rpc     = ctx_rpc_q[op_local];
  assign cur_depth   = ctx_depth_q[op_local];
  assign cur_exited  = exited_q[op_local];
  assign cur_launch  = launch_mask_q[op_local];

  assign exit_exited = cur_exited | cur_mask;
  assign exit_finish = ((cur_launch & ~exit_exited) == '0);

  // Stack entries
  entry_t entry_r;
  entry_t entry_p;
  entry_t entry_top;
  entry_t entry_merged;
  logic   top_merge;
  mask_t  top_live;

  assign entry_r = '{pc: op_q.rpc, rpc: cur_rpc, mask: cur_mask};
  assign entry_p = '{pc: op_q.pc_next, rpc: op_q.rpc, mask: op_q.not_taken};
  assign entry_merged = '{
          pc: entry_top.pc,
          rpc: entry_top.rpc,
          mask: entry_top.mask | op_q.not_taken
      };
  assign top_merge = (entry_top.pc == op_q.pc_next) && (entry_top.rpc == op_q.rpc);
  assign top_live = entry_top.mask & ~work_exited_q;

  // New context after a divergent branch
  mask_t branch_mask;
  pc_t   branch_redirect_pc;
  logic  branch_overflow_r;

  assign branch_mask = op_q.target_is_r ? op_q.not_taken : op_q.taken;
  assign branch_redirect_pc = op_q.target_is_r ? op_q.pc_next : op_q.target;
  assign branch_overflow_r  = op_q.need_p ? (cur_depth >= DEPTH_MAX - depth_t'(1)) :
                                            (cur_depth >= DEPTH_MAX);

  // ==========================================================================
  // Engine
  // ==========================================================================

  logic    ram_access;
  logic    ram_enable;
  logic    ram_write;
  index_t  ram_index;
  entry_t  ram_wdata;
  entry_t  ram_rdata;

  logic    ctx_write;
  mask_t   ctx_mask_d;
  pc_t     ctx_rpc_d;
  depth_t  ctx_depth_d;
  logic    exited_write;

  logic    done_valid;
  logic    redirect_valid;
  pc_t     redirect_pc;
  logic    finish_valid;
  status_e finish_status;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic    decide_pop;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_top = ram_rdata;

  always_comb begin
    state_d        = state_q;
    work_en        = 1'b0;
    work_depth_d   = work_depth_q;
    work_exited_d  = work_exited_q;

    ram_access     = 1'b0;
    ram_write      = 1'b0;
    ram_index      = '0;
    ram_wdata      = entry_p;

    ctx_write      = 1'b0;
    ctx_mask_d     = branch_mask;
    ctx_rpc_d      = op_q.rpc;
    ctx_depth_d    = cur_depth;
    exited_write   = 1'b0;

    done_valid     = 1'b0;
    redirect_valid = 1'b0;
    redirect_pc    = branch_redirect_pc;
    finish_valid   = 1'b0;
    finish_status  = STATUS_EXIT;
    decide_pop     = 1'b0;

    case (state_q)
      ST_IDLE: begin
        if (take_any) begin
          state_d = ST_DECIDE;
        end
      end

      ST_DECIDE: begin
        state_d = ST_IDLE;
        unique case (op_q.kind)
          KIND_JUMP: begin
            redirect_valid = 1'b1;
            redirect_pc    = op_q.target;
            done_valid     = 1'b1;
          end

          KIND_BRANCH: begin
            if (op_q.taken_none) begin
              done_valid = 1'b1;
            end else if (op_q.not_taken_none) begin
              redirect_valid = 1'b1;
              redirect_pc    = op_q.target;
              done_valid     = 1'b1;
            end else if (op_q.need_r) begin
              if (branch_overflow_r) begin
                finish_valid  = 1'b1;
                finish_status = STATUS_STACK_OVERFLOW;
              end else begin
                ram_access = 1'b1;
                ram_write  = 1'b1;
                ram_index  = index_t'(cur_depth);
                ram_wdata  = entry_r;
                if (op_q.need_p) begin
                  work_en      = 1'b1;
                  work_depth_d = cur_depth + depth_t'(1);
                  state_d      = ST_PATH;
                end else begin
                  ctx_write      = 1'b1;
                  ctx_depth_d    = cur_depth + depth_t'(1);
                  redirect_valid = 1'b1;
                  done_valid     = 1'b1;
                end
              end
            end else if (op_q.need_p) begin
              if (cur_depth == '0) begin
                ram_access     = 1'b1;
                ram_write      = 1'b1;
                ram_index      = '0;
                ctx_write      = 1'b1;
                ctx_depth_d    = depth_t'(1);
                redirect_valid = 1'b1;
                done_valid     = 1'b1;
              end else begin
                // Read the top entry first, it may absorb the path entry
                ram_access   = 1'b1;
                ram_index    = index_t'(cur_depth - depth_t'(1));
                work_en      = 1'b1;
                work_depth_d = cur_depth;
                state_d      = ST_MERGE;
              end
            end else begin
              ctx_write      = 1'b1;
              redirect_valid = 1'b1;
              done_valid     = 1'b1;
            end
          end

          KIND_EXIT: begin
            exited_write = 1'b1;
            if (exit_finish) begin
              finish_valid  = 1'b1;
              finish_status = STATUS_EXIT;
            end else begin
              decide_pop = 1'b1;
              if (cur_depth == '0) begin
                // Nothing to pop, the current lanes are gone
                ctx_write  = 1'b1;
                ctx_mask_d = '0;
                ctx_rpc_d  = cur_rpc;
                done_valid = 1'b1;
              end else begin
                ram_access    = 1'b1;
                ram_index     = index_t'(cur_depth - depth_t'(1));
                work_en       = 1'b1;
                work_depth_d  = cur_depth - depth_t'(1);
                work_exited_d = exit_exited;
                state_d       = ST_POP;
              end
            end
          end

          KIND_POP: begin
            decide_pop = 1'b1;
            if (cur_depth == '0) begin
              done_valid = 1'b1;
            end else begin
              ram_access    = 1'b1;
              ram_index     = index_t'(cur_depth - depth_t'(1));
              work_en       = 1'b1;
              work_depth_d  = cur_depth - depth_t'(1);
              work_exited_d = cur_exited;
              state_d       = ST_POP;
            end
          end
        endcase
      end

      ST_PATH: begin
        state_d        = ST_IDLE;
        ram_access     = 1'b1;
        ram_write      = 1'b1;
        ram_index      = index_t'(work_depth_q);
        ctx_write      = 1'b1;
        ctx_depth_d    = work_depth_q + depth_t'(1);
        redirect_valid = 1'b1;
        done_valid     = 1'b1;
      end

      ST_MERGE: begin
        state_d = ST_IDLE;
        if (top_merge) begin
          ram_access     = 1'b1;
          ram_write      = 1'b1;
          ram_index      = index_t'(work_depth_q - depth_t'(1));
          ram_wdata      = entry_merged;
          ctx_write      = 1'b1;
          ctx_depth_d    = work_depth_q;
          redirect_valid = 1'b1;
          done_valid     = 1'b1;
        end else if (work_depth_q >= DEPTH_MAX) begin
          finish_valid  = 1'b1;
          finish_status = STATUS_STACK_OVERFLOW;
        end else begin
          ram_access     = 1'b1;
          ram_write      = 1'b1;
          ram_index      = index_t'(work_depth_q);
          ctx_write      = 1'b1;
          ctx_depth_d    = work_depth_q + depth_t'(1);
          redirect_valid = 1'b1;
          done_valid     = 1'b1;
        end
      end

      ST_POP: begin
        if ((top_live == '0) && (work_depth_q != '0)) begin
          // Every lane of this entry has exited, pop again
          ram_access   = 1'b1;
          ram_index    = index_t'(work_depth_q - depth_t'(1));
          work_en      = 1'b1;
          work_depth_d = work_depth_q - depth_t'(1);
        end else begin
          state_d        = ST_IDLE;
          ctx_write      = 1'b1;
          ctx_mask_d     = top_live;
          ctx_rpc_d      = entry_top.rpc;
          ctx_depth_d    = work_depth_q;
          redirect_valid = 1'b1;
          redirect_pc    = entry_top.pc;
          done_valid     = 1'b1;
        end
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk) begin
    if (work_en) begin
      work_depth_q  <= work_depth_d;
      work_exited_q <= work_exited_d;
    end
  end

  // ==========================================================================
  // Stack RAM
  // ==========================================================================

  logic [RAM_ADDR_W-1:0] ram_addr;

  // Held off in reset so that no access reaches the macros before the
  // engine state has been cleared
  assign ram_enable = rst_n && ram_access;

  always_comb begin
    ram_addr                      = '0;
    ram_addr[LOCAL_W+INDEX_W-1:0] = {op_local, ram_index};
  end

  yws_ram_1rw #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk       (clk),
      .ram_enable(ram_enable),
      .ram_write (ram_write),
      .ram_addr  (ram_addr),
      .ram_wdata (ram_wdata),
      .ram_rdata (ram_rdata)
  );

  // ==========================================================================
  // Per-warp context update
  // ==========================================================================

  for (genvar w = 0; w < LW; w++) begin : g_warp
    logic launch_hit;
    logic engine_hit;
    logic ctx_en;
    logic exited_en;

    assign launch_hit = wc_rs_launch_valid_x && (wc_rs_launch_warp_x == warp_t'(w));
    assign engine_hit = (op_q.warp == warp_t'(w));
    assign ctx_en     = launch_hit || (ctx_write && engine_hit);
    assign exited_en  = launch_hit || (exited_write && engine_hit);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_mask_q[w]  <= '0;
        ctx_rpc_q[w]   <= RPC_BASE;
        ctx_depth_q[w] <= '0;
      end else if (ctx_en) begin
        ctx_mask_q[w]  <= launch_hit ? wc_rs_launch_mask_x : ctx_mask_d;
        ctx_rpc_q[w]   <= launch_hit ? RPC_BASE : ctx_rpc_d;
        ctx_depth_q[w] <= launch_hit ? '0 : ctx_depth_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        exited_q[w] <= '0;
      end else if (exited_en) begin
        exited_q[w] <= launch_hit ? '0 : exit_exited;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        launch_mask_q[w] <= '0;
      end else if (launch_hit) begin
        launch_mask_q[w] <= wc_rs_launch_mask_x;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign rs_oc_branch_ready_d     = engine_idle;
  assign rs_sch_event_ready_i     = rst_n && !event_full_q;

  assign rs_sch_pop_grant_valid_i = take_pop;
  assign rs_sch_pop_grant_warp_i  = pop_grant_warp;

  assign rs_sch_done_valid_x      = done_valid;
  assign rs_sch_done_warp_x       = op_q.warp;

  assign rs_ib_redirect_valid_x   = redirect_valid;
  assign rs_ib_redirect_warp_x    = op_q.warp;
  assign rs_ib_redirect_pc_x      = redirect_pc;

  assign rs_sch_mask_i            = ctx_mask_q;
  assign rs_sch_rpc_i             = ctx_rpc_q;

  assign rs_wc_finish_valid_x     = finish_valid;
  assign rs_wc_finish_x           = '{warp: op_q.warp, status: finish_status, pc: op_q.pc};

endmodule
