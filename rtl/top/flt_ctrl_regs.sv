// APB register block: configuration, status, interrupts and global counters.
module flt_ctrl_regs
  import flt_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    localparam int unsigned QuarIndexBits = $clog2(CFG.conn_count / 32)
) (
    input logic clk_i,
    input logic rst_ni,
    // APB4 completer
    input logic [ApbAddrBits-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [2:0] pprot_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    output logic pready_o,
    output logic [31:0] prdata_o,
    output logic pslverr_o,
    // configuration
    output logic enable_o,
    output logic [BufBits:0] pool_count_o[Pools],
    output logic [2:0] admit_log2_o,
    output logic [15:0] tick_cycles_o,
    output logic [15:0] frag_timeout_o,
    output logic [15:0] irq_mod_count_o,
    output logic [15:0] irq_mod_time_o,
    output logic [15:0] ts_div_o,
    output logic [16:0] tx_quantum_o,
    output logic [31:0] persist_ticks_o,
    output logic [31:0] dack_ticks_o,
    output logic [31:0] challenge_limit_o,
    output logic [31:0] rto_initial_o,
    output logic [31:0] rto_min_o,
    output logic [31:0] rto_max_o,
    // status
    input logic init_done_i,
    input logic cfg_error_i,
    input logic cmd_idle_i,
    // host rings
    output ring_cfg_t cmd_ring_o,
    output ring_cfg_t cc_ring_o,
    output ring_cfg_t rc_ring_o,
    output ring_cfg_t ex_ring_o,
    output ring_cfg_t pr_ring_o,
    output ring_cfg_t pt_ring_o,
    output logic [31:0] cmd_prod_o,
    output logic [31:0] cc_cons_o,
    output logic [31:0] rc_cons_o,
    output logic [31:0] ex_prod_o,
    output logic [31:0] pr_prod_o,
    output logic [31:0] pt_prod_o,
    input logic [31:0] cmd_cons_i,
    input logic [31:0] cc_prod_i,
    input logic [31:0] rc_prod_i,
    input logic [31:0] ex_cons_i,
    input logic [31:0] pr_cons_i,
    input logic [31:0] pt_cons_i,
    // doorbells; the APB write waits while ready is low
    output logic credit_valid_o,
    input logic credit_ready_i,
    output doorbell_t credit_o,
    output logic send_tail_valid_o,
    input logic send_tail_ready_i,
    output doorbell_t send_tail_o,
    // per-connection counter window
    output logic [15:0] conn_ctr_sel_o,  // counter index and connection
    input logic [31:0] conn_ctr_data_i,
    // quarantine bitmap, one word a cycle after its index
    output logic [QuarIndexBits-1:0] quar_index_o,
    input logic [31:0] quar_word_i,
    input logic [ConnBits:0] quar_count_i,
    // events
    input logic [CounterIncBits-1:0] counter_inc_i[GlobalCounters],
    input logic [IrqSources-1:0] irq_event_i,
    input logic [ErrCauses-1:0] err_event_i,
    output logic irq_o,
    // scrubber and audit progress
    input logic scrub_corrected_i,
    input logic scrub_uncorrectable_i,
    input logic scrub_sweep_done_i,
    input logic audit_checked_i,
    input logic audit_return_i,
    input logic audit_sweep_done_i
);

  // REGISTER OFFSETS
  localparam logic [ApbAddrBits-1:0] AddrId = 16'h0000;
  localparam logic [ApbAddrBits-1:0] AddrBuild = 16'h0004;
  localparam logic [ApbAddrBits-1:0] AddrCtrl = 16'h0008;
  localparam logic [ApbAddrBits-1:0] AddrStatus = 16'h000C;
  localparam logic [ApbAddrBits-1:0] AddrPool0 = 16'h0010;
  localparam logic [ApbAddrBits-1:0] AddrPool1 = 16'h0014;
  localparam logic [ApbAddrBits-1:0] AddrPool2 = 16'h0018;
  localparam logic [ApbAddrBits-1:0] AddrAdmit = 16'h001C;
  localparam logic [ApbAddrBits-1:0] AddrTick = 16'h0020;
  localparam logic [ApbAddrBits-1:0] AddrFragTimeout = 16'h0024;
  localparam logic [ApbAddrBits-1:0] AddrIrqModCount = 16'h0028;
  localparam logic [ApbAddrBits-1:0] AddrIrqModTime = 16'h002C;
  localparam logic [ApbAddrBits-1:0] AddrIrqStatus = 16'h0030;
  localparam logic [ApbAddrBits-1:0] AddrIrqMask = 16'h0034;
  localparam logic [ApbAddrBits-1:0] AddrErrCause = 16'h0038;
  localparam logic [ApbAddrBits-1:0] AddrTsDiv = 16'h003C;
  localparam logic [ApbAddrBits-1:0] AddrCmdRing = 16'h0040;
  localparam logic [ApbAddrBits-1:0] AddrTxQuantum = 16'h0054;
  localparam logic [ApbAddrBits-1:0] AddrPersistTicks = 16'h0058;
  localparam logic [ApbAddrBits-1:0] AddrDackTicks = 16'h005C;
  localparam logic [ApbAddrBits-1:0] AddrRtoInitial = 16'h0074;
  localparam logic [ApbAddrBits-1:0] AddrRtoMin = 16'h0078;
  localparam logic [ApbAddrBits-1:0] AddrRtoMax = 16'h007C;
  localparam logic [ApbAddrBits-1:0] RingBaseLo = 16'h0000;
  localparam logic [ApbAddrBits-1:0] RingBaseHi = 16'h0004;
  localparam logic [ApbAddrBits-1:0] RingSize = 16'h0008;
  localparam logic [ApbAddrBits-1:0] RingProd = 16'h000C;
  localparam logic [ApbAddrBits-1:0] RingCons = 16'h0010;
  localparam logic [ApbAddrBits-1:0] AddrCounterBase = 16'h0100;
  localparam logic [ApbAddrBits-1:0] AddrCounterEnd = 16'h0180;  // spare slots read as zero
  localparam int unsigned CounterIndexBits = 5;
  localparam logic [ApbAddrBits-1:0] AddrConnCtrSel = 16'h0180;
  localparam logic [ApbAddrBits-1:0] AddrConnCtrData = 16'h0184;
  localparam logic [ApbAddrBits-1:0] AddrQuarCount = 16'h0188;
  localparam logic [ApbAddrBits-1:0] AddrScrubPasses = 16'h0190;
  localparam logic [ApbAddrBits-1:0] AddrScrubCorrected = 16'h0194;
  localparam logic [ApbAddrBits-1:0] AddrScrubUncorrectable = 16'h0198;
  localparam logic [ApbAddrBits-1:0] AddrAuditSweeps = 16'h019C;
  localparam logic [ApbAddrBits-1:0] AddrAuditChecked = 16'h01A0;
  localparam logic [ApbAddrBits-1:0] AddrAuditReturned = 16'h01A4;
  localparam logic [ApbAddrBits-1:0] AddrChallengeLimit = 16'h01A8;
  localparam logic [ApbAddrBits-1:0] AddrQuarBase = 16'h1000;
  localparam logic [ApbAddrBits-1:0] AddrQuarEnd = 16'h1200;
  localparam logic [ApbAddrBits-1:0] AddrSendTail = 16'h4000;
  localparam logic [ApbAddrBits-1:0] AddrRxCredit = 16'h8000;
  localparam logic [ApbAddrBits-1:0] AddrDoorbellEnd = 16'hC000;
  localparam int unsigned Rings = 6;
  localparam int unsigned RingCmd = 0;
  localparam int unsigned RingCc = 1;
  localparam int unsigned RingRc = 2;
  localparam int unsigned RingEx = 3;
  localparam int unsigned RingPr = 4;
  localparam int unsigned RingPt = 5;

  localparam logic [31:0] IdValue = 32'h464C_5401;
  localparam logic [16:0] QuantumMax = 17'd65536;
  localparam int unsigned RtoBits = 28;

  // ACCESS DECODE
  logic access;
  logic write_access;
  logic read_access;
  logic full_strobe;
  logic [ApbAddrBits-1:0] setup_addr;
  logic [ApbAddrBits-1:0] access_addr_q;

  // The access decodes the address from flops to keep paddr_i off the paths to the APB outputs. APB
  // holds paddr_i from the setup phase to the end of the access, so flops taken while psel_i is high
  // always hold the address of the access.
  assign setup_addr = {paddr_i[ApbAddrBits-1:2], 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_addr_q <= '0;
    end else if (psel_i) begin
      access_addr_q <= setup_addr;
    end
  end

  assign access = psel_i && penable_i && pready_o;
  assign write_access = access && pwrite_i;
  assign read_access = access && !pwrite_i;
  assign full_strobe = &pstrb_i;

  // The bitmap word is looked up in the setup phase, so it is ready for the access phase
  assign quar_index_o = QuarIndexBits'((setup_addr - AddrQuarBase) >> 2);

  // READ SELECT
  // One select bit per readable word, decoded in the setup phase and registered with the flags of the
  // access, so the access phase only gates register values onto prdata_o.
  typedef enum int unsigned {
    WordId,
    WordBuild,
    WordCtrl,
    WordStatus,
    WordPool0,
    WordPool1,
    WordPool2,
    WordAdmit,
    WordTick,
    WordFragTimeout,
    WordIrqModCount,
    WordIrqModTime,
    WordIrqStatus,
    WordIrqMask,
    WordErrCause,
    WordTsDiv,
    WordTxQuantum,
    WordPersistTicks,
    WordDackTicks,
    WordChallengeLimit,
    WordRtoInitial,
    WordRtoMin,
    WordRtoMax,
    WordQuarCount,
    WordScrubPasses,
    WordScrubCorrected,
    WordScrubUncorrectable,
    WordAuditSweeps,
    WordAuditChecked,
    WordAuditReturned,
    WordConnCtrSel,
    WordConnCtrData,
    FixedWords
  } word_e;

  localparam logic [ApbAddrBits-1:0] FixedAddr[FixedWords] = '{
      AddrId,
      AddrBuild,
      AddrCtrl,
      AddrStatus,
      AddrPool0,
      AddrPool1,
      AddrPool2,
      AddrAdmit,
      AddrTick,
      AddrFragTimeout,
      AddrIrqModCount,
      AddrIrqModTime,
      AddrIrqStatus,
      AddrIrqMask,
      AddrErrCause,
      AddrTsDiv,
      AddrTxQuantum,
      AddrPersistTicks,
      AddrDackTicks,
      AddrChallengeLimit,
      AddrRtoInitial,
      AddrRtoMin,
      AddrRtoMax,
      AddrQuarCount,
      AddrScrubPasses,
      AddrScrubCorrected,
      AddrScrubUncorrectable,
      AddrAuditSweeps,
      AddrAuditChecked,
      AddrAuditReturned,
      AddrConnCtrSel,
      AddrConnCtrData
  };

  localparam logic [FixedWords-1:0] FixedReadOnly = (FixedWords)'(
      (1 << WordId) | (1 << WordBuild) | (1 << WordStatus) | (1 << WordQuarCount)
      | (1 << WordScrubPasses) | (1 << WordScrubCorrected) | (1 << WordScrubUncorrectable)
      | (1 << WordAuditSweeps) | (1 << WordAuditChecked) | (1 << WordAuditReturned)
      | (1 << WordConnCtrData));

  localparam int unsigned RingFields = 5;  // BASE_LO, BASE_HI, SIZE, PROD, CONS
  localparam int unsigned WordRing = FixedWords;
  localparam int unsigned WordCounter = WordRing + Rings * RingFields;
  localparam int unsigned WordQuar = WordCounter + GlobalCounters;
  localparam int unsigned ReadWords = WordQuar + 1;

  logic [ReadWords-1:0] read_select;
  logic [ReadWords-1:0] read_select_q;
  logic setup_hit;
  logic setup_read_only;
  logic setup_ring_word;
  logic [2:0] setup_ring_index;
  logic [ApbAddrBits-1:0] setup_ring_field;
  logic setup_host_count_field;
  logic setup_counter_window;
  logic [CounterIndexBits-1:0] setup_counter_index;
  logic setup_quar_window;
  logic setup_tail_window;
  logic setup_credit_window;
  logic setup_doorbell_in_range;

  assign setup_ring_index = 3'((setup_addr - AddrCmdRing) >> 5);
  assign setup_ring_field = setup_addr & 16'h001F;
  assign setup_ring_word = setup_addr >= AddrCmdRing && setup_addr < AddrCounterBase
      && setup_ring_field <= RingCons;
  assign setup_host_count_field = (setup_ring_index == 3'(RingCc) || setup_ring_index == 3'(RingRc))
      ? setup_ring_field == RingCons : setup_ring_field == RingProd;
  assign setup_counter_window = (setup_addr >= AddrCounterBase) && (setup_addr < AddrCounterEnd);
  assign setup_counter_index = CounterIndexBits'((setup_addr - AddrCounterBase) >> 2);
  assign setup_quar_window = (setup_addr >= AddrQuarBase) && (setup_addr < AddrQuarEnd);
  assign setup_tail_window = (setup_addr >= AddrSendTail) && (setup_addr < AddrRxCredit);
  assign setup_credit_window = (setup_addr >= AddrRxCredit) && (setup_addr < AddrDoorbellEnd);
  assign setup_doorbell_in_range = 32'(setup_addr[ConnBits+1:2]) < CFG.conn_count;

  // The QUARANTINE window keeps its full size in the reduced builds, where the words past the
  // bitmap read as zero
  always_comb begin
    read_select = '0;
    setup_hit = 1'b0;
    setup_read_only = 1'b0;
    for (int word = 0; word < FixedWords; word++) begin
      if (setup_addr == FixedAddr[word]) begin
        read_select[word] = 1'b1;
        setup_hit = 1'b1;
        setup_read_only = FixedReadOnly[word];
      end
    end
    if (setup_ring_word) begin
      read_select[WordRing+RingFields*setup_ring_index+32'(setup_ring_field>>2)] = 1'b1;
      setup_hit = 1'b1;
      setup_read_only = setup_ring_field >= RingProd && !setup_host_count_field;
    end
    if (setup_counter_window) begin
      if (32'(setup_counter_index) < GlobalCounters) begin
        read_select[WordCounter+32'(setup_counter_index)] = 1'b1;
      end
      setup_hit = 1'b1;
      setup_read_only = 1'b1;
    end
    if (setup_quar_window) begin
      read_select[WordQuar] = setup_addr < AddrQuarBase + ApbAddrBits'(4 * (CFG.conn_count / 32));
      setup_hit = 1'b1;
      setup_read_only = 1'b1;
    end
    if (setup_tail_window || setup_credit_window) begin
      setup_hit = 1'b1;
    end
  end

  logic decode_hit_q;
  logic read_only_q;
  logic tail_window_q;
  logic credit_window_q;
  logic doorbell_in_range_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_select_q       <= '0;
      decode_hit_q        <= 1'b0;
      read_only_q         <= 1'b0;
      tail_window_q       <= 1'b0;
      credit_window_q     <= 1'b0;
      doorbell_in_range_q <= 1'b0;
    end else if (psel_i) begin
      read_select_q       <= read_select;
      decode_hit_q        <= setup_hit;
      read_only_q         <= setup_read_only;
      tail_window_q       <= setup_tail_window;
      credit_window_q     <= setup_credit_window;
      doorbell_in_range_q <= setup_doorbell_in_range;
    end
  end

  // READY AFTER RESET
  // The flop clears with the reset, so an access started while the logic is in reset waits.
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // DOORBELLS
  // A doorbell write is offered in its access phase and completes in the cycle the unit takes it.
  // Connections past CFG.conn_count exist only in the reduced builds and are refused.
  conn_id_t doorbell_id;
  logic     doorbell_write;

  assign doorbell_id = access_addr_q[ConnBits+1:2];
  assign doorbell_write = psel_i && penable_i && ready_q && pwrite_i && full_strobe && doorbell_in_range_q;

  assign send_tail_valid_o = doorbell_write && tail_window_q;
  assign send_tail_o = '{id: doorbell_id, value: pwdata_i};
  assign credit_valid_o = doorbell_write && credit_window_q;
  assign credit_o = '{id: doorbell_id, value: pwdata_i};

  // A CONN_CTR_DATA read waits until the counter unit has read the record a CONN_CTR_SEL write selected
  logic [1:0] ctr_settle_q;
  logic       ctr_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_settle_q <= '0;
    end else if (write_access && full_strobe && access_addr_q == AddrConnCtrSel) begin
      ctr_settle_q <= 2'd3;
    end else if (ctr_settle_q != '0) begin
      ctr_settle_q <= ctr_settle_q - 2'd1;
    end
  end

  assign ctr_wait = psel_i && !pwrite_i && read_select_q[WordConnCtrData] && ctr_settle_q != '0;

  assign pready_o = ready_q && !(send_tail_valid_o && !send_tail_ready_i) && !(credit_valid_o && !credit_ready_i)
      && !ctr_wait;

  // CONFIGURATION REGISTERS
  logic enable_q;
  logic enabled_once_q;
  logic [BufBits:0] pool_count_q[Pools];
  logic [2:0] admit_q;
  logic [15:0] tick_q;
  logic [15:0] frag_timeout_q;
  logic [15:0] irq_mod_count_q;
  logic [15:0] irq_mod_time_q;
  logic [15:0] ts_div_q;
  logic [16:0] tx_quantum_q;
  logic [31:0] persist_ticks_q;
  logic [31:0] dack_ticks_q;
  logic [31:0] challenge_limit_q;
  logic [RtoBits-1:0] rto_initial_q;
  logic [RtoBits-1:0] rto_min_q;
  logic [RtoBits-1:0] rto_max_q;
  logic quantum_legal;
  logic rto_order_ok_q;  // 1 <= RTO_MIN <= RTO_INITIAL <= RTO_MAX
  logic enable_refused;
  logic [IrqSources-1:0] irq_status_q;
  logic [IrqSources-1:0] irq_mask_q;
  logic [ErrCauses-1:0] err_cause_q;
  logic config_write;
  logic [31:0] ring_base_lo_q[Rings];
  logic [31:0] ring_base_hi_q[Rings];
  logic [4:0] ring_size_q[Rings];
  logic [31:0] host_count_q[Rings];  // the host's own index of each ring
  logic [ConnBits-1:0] ctr_conn_q;
  logic [3:0] ctr_index_q;
  logic ring_write;
  logic [2:0] ring_index;
  logic [ApbAddrBits-1:0] ring_field;
  logic ring_frozen;
  logic host_count_field;

  assign config_write   = write_access && full_strobe && !enabled_once_q;
  assign quantum_legal  = pwdata_i != '0 && pwdata_i <= 32'(QuantumMax);

  // ENABLE is refused while the RTO limits are out of order, because flt_rtx clamps with them. The
  // order is registered, which is in time since an APB access follows a write by two cycles or more.
  assign enable_refused = pwdata_i[0] && !enabled_once_q && !rto_order_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rto_order_ok_q <= 1'b1;
    end else begin
      rto_order_ok_q <= rto_min_q != '0 && rto_min_q <= rto_initial_q && rto_initial_q <= rto_max_q;
    end
  end

  // Ring blocks are 32 bytes apart from 0x040. The command ring keeps its base and size once enabled.
  assign ring_index = 3'((access_addr_q - AddrCmdRing) >> 5);
  assign ring_field = access_addr_q & 16'h001F;
  assign ring_write = write_access && full_strobe && access_addr_q >= AddrCmdRing && access_addr_q < AddrCounterBase
      && ring_field <= RingCons;
  assign ring_frozen = ring_index == 3'(RingCmd) && enabled_once_q;
  assign host_count_field = (ring_index == 3'(RingCc) || ring_index == 3'(RingRc)) ? ring_field == RingCons :
      ring_field == RingProd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ring = 0; ring < Rings; ring++) begin
        ring_base_lo_q[ring] <= '0;
        ring_base_hi_q[ring] <= '0;
        ring_size_q[ring]    <= '0;
        host_count_q[ring]   <= '0;
      end
      ctr_conn_q  <= '0;
      ctr_index_q <= '0;
    end else begin
      if (ring_write) begin
        unique case (ring_field)
          RingBaseLo: if (!ring_frozen) ring_base_lo_q[ring_index] <= pwdata_i;
          RingBaseHi: if (!ring_frozen) ring_base_hi_q[ring_index] <= pwdata_i;
          RingSize: if (!ring_frozen) ring_size_q[ring_index] <= pwdata_i[4:0];
          default: if (host_count_field) host_count_q[ring_index] <= pwdata_i;
        endcase
      end
      if (write_access && full_strobe && access_addr_q == AddrConnCtrSel) begin
        ctr_conn_q  <= pwdata_i[ConnBits-1:0];
        ctr_index_q <= pwdata_i[19:16];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      enabled_once_q <= 1'b0;
      pool_count_q[0] <= (BufBits + 1)'(CFG.pool0_bufs);
      pool_count_q[1] <= (BufBits + 1)'(CFG.pool1_bufs);
      pool_count_q[2] <= (BufBits + 1)'(CFG.pool2_bufs);
      admit_q <= 3'd0;
      tick_q <= 16'd533;
      frag_timeout_q <= 16'd30000;
      irq_mod_count_q <= 16'd1;
      irq_mod_time_q <= 16'd0;
      ts_div_q <= 16'd1000;
      tx_quantum_q <= QuantumMax;
      persist_ticks_q <= 32'd200_000;
      dack_ticks_q <= 32'd40;
      challenge_limit_q <= 32'h03E8_03E8;
      rto_initial_q <= RtoBits'(1_000_000);
      rto_min_q <= RtoBits'(1_000_000);
      rto_max_q <= RtoBits'(60_000_000);
      irq_mask_q <= '0;
    end else begin
      if (write_access && full_strobe && access_addr_q == AddrCtrl && pwdata_i[0] && !enable_refused) begin
        enable_q <= 1'b1;
        enabled_once_q <= 1'b1;
      end
      if (config_write) begin
        unique case (access_addr_q)
          AddrPool0: pool_count_q[0] <= pwdata_i[BufBits:0];
          AddrPool1: pool_count_q[1] <= pwdata_i[BufBits:0];
          AddrPool2: pool_count_q[2] <= pwdata_i[BufBits:0];
          AddrTick: tick_q <= pwdata_i[15:0];
          AddrTsDiv: ts_div_q <= pwdata_i[15:0];
          AddrRtoInitial: rto_initial_q <= pwdata_i[RtoBits-1:0];
          AddrRtoMin: rto_min_q <= pwdata_i[RtoBits-1:0];
          AddrRtoMax: rto_max_q <= pwdata_i[RtoBits-1:0];
          default: ;
        endcase
      end
      if (write_access && full_strobe) begin
        unique case (access_addr_q)
          AddrAdmit: admit_q <= pwdata_i[2:0];
          AddrFragTimeout: frag_timeout_q <= pwdata_i[15:0];
          AddrIrqModCount: irq_mod_count_q <= pwdata_i[15:0];
          AddrIrqModTime: irq_mod_time_q <= pwdata_i[15:0];
          AddrIrqMask: irq_mask_q <= pwdata_i[IrqSources-1:0];
          AddrTxQuantum: if (quantum_legal) tx_quantum_q <= pwdata_i[16:0];
          AddrPersistTicks: persist_ticks_q <= pwdata_i;
          AddrDackTicks: dack_ticks_q <= pwdata_i;
          AddrChallengeLimit: challenge_limit_q <= pwdata_i;
          default: ;
        endcase
      end
    end
  end

  // INTERRUPT STATUS
  // A new event wins over a clear of the same bit in the same cycle, so no event is lost. ERROR reads
  // as set while any error cause is, and clears with the causes.
  logic [IrqSources-1:0] irq_clear;
  logic [ ErrCauses-1:0] err_clear;
  logic [IrqSources-1:0] irq_set;

  assign irq_clear = (write_access && full_strobe && access_addr_q == AddrIrqStatus)
      ? pwdata_i[IrqSources-1:0] : '0;
  assign err_clear = (write_access && full_strobe && access_addr_q == AddrErrCause)
      ? pwdata_i[ErrCauses-1:0] : '0;
  assign irq_set = irq_event_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      err_cause_q  <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      err_cause_q  <= (err_cause_q & ~err_clear) | err_event_i;
    end
  end

  logic [IrqSources-1:0] irq_status_view;
  logic irq_q;

  assign irq_status_view = {
    (irq_status_q[IrqSources-1] || (|err_cause_q)), irq_status_q[IrqSources-2:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_view & irq_mask_q);
    end
  end

  assign irq_o = irq_q;

  // GLOBAL COUNTERS
  // Counters wrap. A read in the cycle of an increment returns the value before it.
  logic [31:0] counter_q[GlobalCounters];

  for (genvar index = 0; index < GlobalCounters; index++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[index] <= '0;
      end else if (|counter_inc_i[index]) begin
        counter_q[index] <= counter_q[index] + 32'(counter_inc_i[index]);
      end
    end
  end

  // SCRUB AND AUDIT STATUS
  // Kept apart from the global counters. The audit's two sweep registers restart at every sweep end,
  // and an event in that cycle belongs to the sweep that ended.
  logic [31:0] scrub_passes_q;
  logic [31:0] scrub_corrected_q;
  logic [31:0] scrub_uncorrectable_q;
  logic [31:0] audit_sweeps_q;
  logic [31:0] audit_checked_q;
  logic [31:0] audit_returned_q;
  logic [31:0] audit_last_returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_passes_q        <= '0;
      scrub_corrected_q     <= '0;
      scrub_uncorrectable_q <= '0;
      audit_sweeps_q        <= '0;
      audit_checked_q       <= '0;
      audit_returned_q      <= '0;
      audit_last_returned_q <= '0;
    end else begin
      if (scrub_sweep_done_i) scrub_passes_q <= scrub_passes_q + 32'd1;
      if (scrub_corrected_i) scrub_corrected_q <= scrub_corrected_q + 32'd1;
      if (scrub_uncorrectable_i) scrub_uncorrectable_q <= scrub_uncorrectable_q + 32'd1;
      if (audit_sweep_done_i) begin
        audit_sweeps_q        <= audit_sweeps_q + 32'd1;
        audit_checked_q       <= '0;
        audit_returned_q      <= '0;
        audit_last_returned_q <= audit_returned_q + 32'(audit_return_i);
      end else begin
        if (audit_checked_i) audit_checked_q <= audit_checked_q + 32'd1;
        if (audit_return_i) audit_returned_q <= audit_returned_q + 32'd1;
      end
    end
  end

  // READ DATA
  logic [31:0] read_word[ReadWords];
  logic [31:0] read_data;
  logic write_refused;
  logic [31:0] build_word;
  logic [31:0] engine_count[Rings];

  assign engine_count[RingCmd] = cmd_cons_i;
  assign engine_count[RingCc] = cc_prod_i;
  assign engine_count[RingRc] = rc_prod_i;
  assign engine_count[RingEx] = ex_cons_i;
  assign engine_count[RingPr] = pr_cons_i;
  assign engine_count[RingPt] = pt_cons_i;

  assign build_word = {
    8'd0, 8'($clog2(CFG.seg_rows)), 8'($clog2(CFG.conn_count)), 4'd0, 4'(CFG.num_ports)
  };

  always_comb begin
    read_word[WordId] = IdValue;
    read_word[WordBuild] = build_word;
    read_word[WordCtrl] = {31'd0, enable_q};
    read_word[WordStatus] = {29'd0, cmd_idle_i, cfg_error_i, init_done_i};
    read_word[WordPool0] = 32'(pool_count_q[0]);
    read_word[WordPool1] = 32'(pool_count_q[1]);
    read_word[WordPool2] = 32'(pool_count_q[2]);
    read_word[WordAdmit] = {29'd0, admit_q};
    read_word[WordTick] = {16'd0, tick_q};
    read_word[WordFragTimeout] = {16'd0, frag_timeout_q};
    read_word[WordIrqModCount] = {16'd0, irq_mod_count_q};
    read_word[WordIrqModTime] = {16'd0, irq_mod_time_q};
    read_word[WordIrqStatus] = 32'(irq_status_view);
    read_word[WordIrqMask] = 32'(irq_mask_q);
    read_word[WordErrCause] = 32'(err_cause_q);
    read_word[WordTsDiv] = {16'd0, ts_div_q};
    read_word[WordTxQuantum] = 32'(tx_quantum_q);
    read_word[WordPersistTicks] = persist_ticks_q;
    read_word[WordDackTicks] = dack_ticks_q;
    read_word[WordChallengeLimit] = challenge_limit_q;
    read_word[WordRtoInitial] = 32'(rto_initial_q);
    read_word[WordRtoMin] = 32'(rto_min_q);
    read_word[WordRtoMax] = 32'(rto_max_q);
    read_word[WordQuarCount] = 32'(quar_count_i);
    read_word[WordScrubPasses] = scrub_passes_q;
    read_word[WordScrubCorrected] = scrub_corrected_q;
    read_word[WordScrubUncorrectable] = scrub_uncorrectable_q;
    read_word[WordAuditSweeps] = audit_sweeps_q;
    read_word[WordAuditChecked] = audit_checked_q;
    read_word[WordAuditReturned] = audit_last_returned_q;
    read_word[WordConnCtrSel] = {12'd0, ctr_index_q, 4'd0, ctr_conn_q};
    read_word[WordConnCtrData] = conn_ctr_data_i;
    for (int ring = 0; ring < Rings; ring++) begin
      read_word[WordRing+RingFields*ring] = ring_base_lo_q[ring];
      read_word[WordRing+RingFields*ring+1] = ring_base_hi_q[ring];
      read_word[WordRing+RingFields*ring+2] = 32'(ring_size_q[ring]);
      if (ring == RingCc || ring == RingRc) begin
        read_word[WordRing+RingFields*ring+3] = engine_count[ring];
        read_word[WordRing+RingFields*ring+4] = host_count_q[ring];
      end else begin
        read_word[WordRing+RingFields*ring+3] = host_count_q[ring];
        read_word[WordRing+RingFields*ring+4] = engine_count[ring];
      end
    end
    for (int index = 0; index < GlobalCounters; index++) begin
      read_word[WordCounter+index] = counter_q[index];
    end
    read_word[WordQuar] = quar_word_i;
  end

  always_comb begin
    read_data = '0;
    for (int word = 0; word < ReadWords; word++) begin
      read_data |= read_select_q[word] ? read_word[word] : '0;
    end
  end

  assign write_refused = (read_select_q[WordCtrl] && enable_refused)
      || (read_select_q[WordTxQuantum] && !quantum_legal)
      || ((tail_window_q || credit_window_q) && !doorbell_in_range_q);

  assign prdata_o = read_access ? read_data : '0;
  assign pslverr_o = access && (!decode_hit_q || (pwrite_i && (read_only_q || write_refused || !full_strobe)));

  // CONFIGURATION OUTPUTS
  assign enable_o = enable_q;
  assign pool_count_o = pool_count_q;
  assign admit_log2_o = admit_q;
  assign tick_cycles_o = tick_q;
  assign frag_timeout_o = frag_timeout_q;
  assign irq_mod_count_o = irq_mod_count_q;
  assign irq_mod_time_o = irq_mod_time_q;
  assign ts_div_o = ts_div_q;
  assign tx_quantum_o = tx_quantum_q;
  assign persist_ticks_o = persist_ticks_q;
  assign dack_ticks_o = dack_ticks_q;
  assign challenge_limit_o = challenge_limit_q;
  assign rto_initial_o = 32'(rto_initial_q);
  assign rto_min_o = 32'(rto_min_q);
  assign rto_max_o = 32'(rto_max_q);

  for (genvar ring = 0; ring < Rings; ring++) begin : g_ring
    ring_cfg_t ring_cfg;

    assign ring_cfg = '{
            base: {ring_base_hi_q[ring], ring_base_lo_q[ring]},
            log2_entries: ring_size_q[ring]
        };
  end

  assign cmd_ring_o = g_ring[RingCmd].ring_cfg;
  assign cc_ring_o  = g_ring[RingCc].ring_cfg;
  assign rc_ring_o  = g_ring[RingRc].ring_cfg;
  assign ex_ring_o  = g_ring[RingEx].ring_cfg;
  assign pr_ring_o  = g_ring[RingPr].ring_cfg;
  assign pt_ring_o  = g_ring[RingPt].ring_cfg;
  // DOORBELL HOLD
  // The producer counts read as zero until INIT_DONE, so no ring entry is fetched while the engine
  // is disabled. A count written earlier is acted on once the engine is up.
  logic doorbells_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) doorbells_open_q <= 1'b0;
    else if (enable_q && init_done_i) doorbells_open_q <= 1'b1;
  end

  assign cmd_prod_o = doorbells_open_q ? host_count_q[RingCmd] : '0;
  assign cc_cons_o = host_count_q[RingCc];
  assign rc_cons_o = host_count_q[RingRc];
  assign ex_prod_o = doorbells_open_q ? host_count_q[RingEx] : '0;
  assign pr_prod_o = doorbells_open_q ? host_count_q[RingPr] : '0;
  assign pt_prod_o = doorbells_open_q ? host_count_q[RingPt] : '0;
  assign conn_ctr_sel_o = {ctr_index_q, ctr_conn_q};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_penable_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);

  a_access_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && ready_q |-> access_addr_q == setup_addr);

  a_stable_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ));

  a_irq_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(irq_o));

  a_tail_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_tail_valid_o && !send_tail_ready_i |=> send_tail_valid_o && $stable(
      send_tail_o
  ));

  a_credit_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_valid_o && !credit_ready_i |=> credit_valid_o && $stable(
      credit_o
  ));

  a_doorbell_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (send_tail_valid_o && send_tail_ready_i) || (credit_valid_o && credit_ready_i) |-> pready_o);
`endif

endmodule
