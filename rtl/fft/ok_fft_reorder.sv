module ok_fft_reorder
  import ok_pkg::*;
  import ok_fft_pkg::*;
#(
    parameter  int SLOTS  = 2,
    localparam int SLOT_W = $clog2(SLOTS)
) (
    input  logic            clk,
    input  logic            rst_n,
           ok_cfg_if.fft    cfg,
           ok_bin_if.source bin_out,
    input  logic            accept_job,
    input  logic            accept_marker,
    input  logic            accept_poison,
    input  job_header_t     accept_header,
    output logic            queue_ready,
    output logic            slot_free,
    output logic            writing,
    input  logic            adv,
    input  bin_t            engine_bin,
    input  logic            engine_flag
);

  localparam int QUEUE_DEPTH = 4;
  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int WORD_W = $bits(bin_t);

  typedef struct packed {
    logic marker;
    job_header_t header;
  } entry_t;

  typedef struct packed {
    job_header_t header;
    logic marker;
    bin_kind_e kind;
    logic [BIN_IDX_W-1:0] bin;
    logic pilot_negative;
    bin_t [NANT-1:0] data;
    logic first;
    logic last;
  } beat_t;

  // one read in flight per stage
  typedef struct packed {
    logic marker;
    job_header_t header;
    bin_kind_e kind;
    logic from_list;
    logic [BIN_IDX_W-1:0] bin;
    logic pilot_negative;
    logic [SLOT_W-1:0] slot;
    logic first;
    logic last;
  } read_t;

  typedef enum logic [1:0] {
    READ_PILOTS,
    READ_DATA,
    READ_ALL
  } phase_e;

  slot_state_e [SLOTS-1:0] slot_state;
  logic [SLOTS-1:0][LOG2N_W-1:0] slot_log2n;
  logic [SLOTS-1:0] slot_two_ant;
  logic [SLOTS-1:0] slot_poison;
  logic [SLOT_W-1:0] open_slot;
  logic [SLOT_W-1:0] reserve_slot;
  logic [SLOT_W-1:0] write_slot;
  logic [SLOT_W-1:0] read_slot;
  logic [SLOTS-1:0] reserve_now;
  logic [SLOTS-1:0] filled_now;
  logic [SLOTS-1:0] freed_now;

  entry_t queue_in;
  entry_t queue_head;
  logic queue_valid;
  logic queue_pop;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  // writer
  logic write_active;
  logic write_block;
  logic [BIN_IDX_W-1:0] write_position;
  logic [BIN_IDX_W-1:0] position;
  logic [BIN_IDX_W-1:0] write_addr;
  logic write_now;
  logic [LOG2N_W-1:0] write_log2n;
  logic block_done;

  // reader
  logic reading;
  phase_e phase;
  job_header_t read_header;
  logic [SLOT_W-1:0] read_job_slot;
  logic [LOG2N_W-1:0] read_log2n;
  logic [BIN_IDX_W-1:0] read_index;
  logic [BIN_IDX_W-1:0] phase_last;
  logic [NDATA_W-1:0] data_count;
  logic read_first;
  logic issue;
  logic issue_last;
  logic credit;
  logic start_job;
  logic skip_job;
  logic [NPILOT_W-1:0] head_npilot;
  logic [NDATA_W-1:0] head_ndata;
  logic issue_valid;
  logic a_valid;
  logic b_valid;
  logic c_valid;
  logic d_valid;
  logic e_valid;
  read_t issue_read;
  read_t stage_a;
  read_t stage_b;
  read_t stage_c;
  read_t stage_d;
  read_t stage_e;
  logic [2:0] in_flight;
  logic [BIN_IDX_W-1:0] list_bin;

  logic [SLOTS-1:0][NANT-1:0] ram_en;
  logic [SLOTS-1:0][NANT-1:0] ram_we;
  logic [SLOTS-1:0][NANT-1:0][BIN_IDX_W-1:0] ram_addr;
  logic [SLOTS-1:0][NANT-1:0][WORD_W-1:0] ram_rdata;

  beat_t out_in;
  beat_t out_head;
  logic out_push;
  logic out_valid;
  logic out_ready;
  logic [OUT_COUNT_W-1:0] out_count;

  // unused configuration, and buffer status that only the checker looks at
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused = ^{cfg.active_valid, cfg.active_bank, cfg.bank_activate, cfg.global_cfg,
                    cfg.soft_reset, cfg.mode, out_ready, queue_count, stage_e.from_list};

  // order of jobs and markers
  assign queue_in.marker = accept_marker;
  assign queue_in.header = accept_header;

  ok_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (accept_job || accept_marker),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .count    (queue_count)
  );

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] slot);
    return slot == SLOT_W'(SLOTS - 1) ? '0 : slot + 1'b1;
  endfunction

  // slots are reserved, written and read in turn
  assign slot_free = slot_state[reserve_slot] == SLOT_FREE;

  always_comb begin
    writing = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      writing = writing || slot_state[s] == SLOT_WRITING;
    end
  end

  always_comb begin
    reserve_now = '0;
    filled_now = '0;
    freed_now = '0;
    reserve_now[reserve_slot] = accept_job;
    filled_now[write_slot] = block_done && write_block == slot_two_ant[write_slot];
    if (c_valid && !stage_c.marker && stage_c.last) begin
      freed_now[stage_c.slot] = 1'b1;
    end
    if (skip_job) begin
      freed_now[read_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_state <= {SLOTS{SLOT_FREE}};
      reserve_slot <= '0;
      write_slot <= '0;
      read_slot <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (reserve_now[s]) begin
          slot_state[s] <= SLOT_WRITING;
        end else if (filled_now[s]) begin
          slot_state[s] <= SLOT_FULL;
        end else if (freed_now[s]) begin
          slot_state[s] <= SLOT_FREE;
        end
      end
      if (accept_job) begin
        reserve_slot <= next_slot(reserve_slot);
      end
      if (filled_now[write_slot]) begin
        write_slot <= next_slot(write_slot);
      end
      if (start_job || skip_job) begin
        read_slot <= next_slot(read_slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_log2n   <= '0;
      slot_two_ant <= '0;
    end else if (accept_job) begin
      slot_log2n[reserve_slot]   <= accept_header.log2n;
      slot_two_ant[reserve_slot] <= accept_header.two_ant;
    end
  end

  // poison can be raised on any beat of a job, so it is collected per slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_poison <= '0;
      open_slot   <= '0;
    end else if (accept_job) begin
      slot_poison[reserve_slot] <= accept_header.poison;
      open_slot <= reserve_slot;
    end else if (accept_poison) begin
      slot_poison[open_slot] <= 1'b1;
    end
  end

  // writer, bins arrive in bit-reversed order
  assign write_log2n = slot_log2n[write_slot];
  assign position = engine_flag ? '0 : write_position;
  assign write_now = adv && (engine_flag || write_active);
  assign write_addr = bit_reverse(position, write_log2n);
  assign block_done = write_now && position == BIN_IDX_W'((1 << write_log2n) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_active <= 1'b0;
      write_block <= 1'b0;
      write_position <= '0;
    end else if (write_now) begin
      write_position <= position + 1'b1;
      write_active   <= !block_done;
      if (block_done) begin
        write_block <= write_block == slot_two_ant[write_slot] ? 1'b0 : 1'b1;
      end
    end
  end

  // reader
  assign head_npilot = cfg.mode[queue_head.header.bank].npilot;
  assign head_ndata = cfg.mode[queue_head.header.bank].ndata;
  assign in_flight = 3'(a_valid) + 3'(b_valid) + 3'(c_valid) + 3'(d_valid) + 3'(e_valid);
  assign credit = OUT_COUNT_W'(out_count) + OUT_COUNT_W'(in_flight) < OUT_COUNT_W'(OUT_DEPTH);

  always_comb begin
    start_job = 1'b0;
    skip_job  = 1'b0;
    queue_pop = 1'b0;
    if (!reading && queue_valid) begin
      if (queue_head.marker) begin
        queue_pop = credit;
      end else if (slot_state[read_slot] == SLOT_FULL) begin
        queue_pop = 1'b1;
        if (queue_head.header.job_type == JOB_DATA && head_npilot == '0 && head_ndata == '0) begin
          skip_job = 1'b1;
        end else begin
          start_job = 1'b1;
        end
      end
    end
  end

  assign issue = reading && credit;
  assign issue_last = read_index == phase_last && (phase != READ_PILOTS || data_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= 1'b0;
    end else if (start_job) begin
      reading <= 1'b1;
    end else if (issue && issue_last) begin
      reading <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_header <= '0;
      read_job_slot <= '0;
      read_log2n <= '0;
      read_index <= '0;
      read_first <= 1'b0;
      data_count <= '0;
      phase <= READ_ALL;
      phase_last <= '0;
    end else if (start_job) begin
      read_header <= queue_head.header;
      read_header.poison <= queue_head.header.poison || slot_poison[read_slot];
      read_job_slot <= read_slot;
      read_log2n <= queue_head.header.log2n;
      read_index <= '0;
      read_first <= 1'b1;
      data_count <= head_ndata;
      if (queue_head.header.job_type != JOB_DATA) begin
        phase <= READ_ALL;
        phase_last <= BIN_IDX_W'((1 << queue_head.header.log2n) - 1);
      end else if (head_npilot != '0) begin
        phase <= READ_PILOTS;
        phase_last <= BIN_IDX_W'(head_npilot - 1'b1);
      end else begin
        phase <= READ_DATA;
        phase_last <= BIN_IDX_W'(head_ndata - 1'b1);
      end
    end else if (issue) begin
      read_first <= 1'b0;
      if (read_index == phase_last && phase == READ_PILOTS) begin
        phase <= READ_DATA;
        phase_last <= BIN_IDX_W'(data_count - 1'b1);
        read_index <= '0;
      end else begin
        read_index <= read_index + 1'b1;
      end
    end
  end

  // list reads, answered CFG_RD_LATENCY cycles later
  assign cfg.list_rd_en = issue && phase != READ_ALL;
  assign cfg.list_rd_bank = read_header.bank;
  assign cfg.list_rd_pilot = phase == READ_PILOTS;
  assign cfg.list_rd_addr = read_index;

  assign issue_valid = (queue_pop && queue_head.marker) || issue;

  always_comb begin
    issue_read = '0;
    if (queue_pop && queue_head.marker) begin
      issue_read.marker = 1'b1;
      issue_read.header = queue_head.header;
      issue_read.kind   = BIN_ALL;
      issue_read.first  = 1'b1;
      issue_read.last   = 1'b1;
    end else if (issue) begin
      issue_read.header = read_header;
      issue_read.from_list = phase != READ_ALL;
      issue_read.slot = read_job_slot;
      issue_read.first = read_first;
      issue_read.last = issue_last;
      case (phase)
        READ_PILOTS: issue_read.kind = BIN_PILOT;
        READ_DATA: issue_read.kind = BIN_DATA;
        default: issue_read.kind = BIN_ALL;
      endcase
      // frequency order starts at bin N/2
      issue_read.bin = read_index ^ BIN_IDX_W'(1 << (read_log2n - 1'b1));
    end
  end

  assign list_bin = cfg.list_rd_data[BIN_IDX_W-1:0] & BIN_IDX_W'((1 << stage_b.header.log2n) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      c_valid <= 1'b0;
      d_valid <= 1'b0;
      e_valid <= 1'b0;
    end else begin
      a_valid <= issue_valid;
      b_valid <= a_valid;
      c_valid <= b_valid;
      d_valid <= c_valid;
      e_valid <= d_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_a <= issue_read;
    stage_b <= stage_a;
    stage_c <= stage_b;
    if (stage_b.from_list) begin
      stage_c.bin <= list_bin;
      stage_c.pilot_negative <= stage_b.kind == BIN_PILOT && cfg.list_rd_data[BIN_IDX_W];
    end
    stage_d <= stage_c;
    stage_e <= stage_d;
  end

  // reorder memories, one per slot and antenna
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int a = 0; a < NANT; a++) begin
        ram_we[s][a] = write_now && write_slot == SLOT_W'(s) && write_block == 1'(a);
        ram_en[s][a] = ram_we[s][a] || (c_valid && !stage_c.marker && stage_c.slot == SLOT_W'(s)
            && (a == 0 || slot_two_ant[s]));
        ram_addr[s][a] = ram_we[s][a] ? write_addr : stage_c.bin;
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    for (genvar a = 0; a < NANT; a++) begin : g_antenna
      ok_ram_sp #(
          .DEPTH(NMAX),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[s][a]),
          .we   (ram_we[s][a]),
          .addr (ram_addr[s][a]),
          .wdata(engine_bin),
          .rdata(ram_rdata[s][a])
      );
    end
  end

  // output buffer
  assign out_push = e_valid;

  always_comb begin
    out_in.header = stage_e.header;
    out_in.marker = stage_e.marker;
    out_in.kind = stage_e.kind;
    out_in.bin = stage_e.bin;
    out_in.pilot_negative = stage_e.pilot_negative;
    out_in.first = stage_e.first;
    out_in.last = stage_e.last;
    out_in.data = '0;
    if (!stage_e.marker) begin
      out_in.data[0] = ram_rdata[stage_e.slot][0];
      if (stage_e.header.two_ant) begin
        out_in.data[1] = ram_rdata[stage_e.slot][1];
      end
    end
  end

  ok_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (out_push),
      .in_ready (out_ready),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(bin_out.ready && rst_n),
      .out_data (out_head),
      .count    (out_count)
  );

  // nothing is offered while in reset
  assign bin_out.valid = out_valid && rst_n;
  assign bin_out.header = out_head.header;
  assign bin_out.marker = out_head.marker;
  assign bin_out.kind = out_head.kind;
  assign bin_out.bin = out_head.bin;
  assign bin_out.pilot_negative = out_head.pilot_negative;
  assign bin_out.data = out_head.data;
  assign bin_out.first = out_head.first;
  assign bin_out.last = out_head.last;

endmodule
