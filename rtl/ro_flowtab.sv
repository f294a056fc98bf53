module ro_flowtab
  import ro_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ing_sched_lookup_valid_s1,
    input  flow_t                       ing_sched_lookup_flow_s1,
    output logic                        flowtab_ebrr_arrival_fresh_s2,
    output round_t                      flowtab_ebrr_arrival_ec_s2,
    output logic                        flowtab_ebrr_arrival_parity_error_s2,
    input  logic                        ebrr_flowtab_activate_valid_s2,
    input  flow_t                       ebrr_flowtab_activate_flow_s2,
    input  logic                        ebrr_flowtab_charge_valid_s2,
    input  flow_t                       ebrr_flowtab_charge_flow_s2,
    input  credit_t                     ebrr_flowtab_charge_credit_s2,
    input  round_t                      ebrr_flowtab_charge_ec_s2,
    input  logic                        ebrr_flowtab_release_valid_s2,
    input  flow_t                       ebrr_flowtab_release_flow_s2,
    input  logic                        ebrr_flowtab_release_queued_s2,
    input  logic                        ebrr_flowtab_select_valid_s2,
    input  flow_t                       ebrr_flowtab_select_flow_s2,
    input  flow_t                       alist_flowtab_head_flow_s2,
    input  logic                        alist_flowtab_head_selected_s2,
    input  flow_words_t                 alist_flowtab_select_words_s2,
    input  flow_t                       alist_flowtab_ahead_flow_s2,
    output flow_words_t                 flowtab_alist_ahead_words_s2,
    output credit_t                     flowtab_alist_held_credit,
    output flow_words_t                 flowtab_ebrr_arrival_words_s2,
    input  logic                        ebrr_flowtab_release_pick_valid,
    input  flow_t                       ebrr_flowtab_release_pick_flow,
    output flow_words_t                 flowtab_ebrr_release_words_s2,
    output logic                        flowtab_ebrr_repair_busy,
    output credit_t                     flowtab_ebrr_select_credit_s3,
    output quantum_t                    flowtab_ebrr_select_phi_s3,
    output logic                        flowtab_ebrr_select_fresh_s3,
    output logic                        flowtab_ebrr_select_parity_error_s3,
    output logic                        flowtab_ebrr_select_phi_bad_s3,
    output quantum_t                    flowtab_ebrr_select_quantum_s3,
    input  round_t                      ebrr_flowtab_round,
    input  logic        [NUM_FLOWS-1:0] ebrr_flowtab_flow_idle,
    output logic                        flowtab_ebrr_sweep_parity_error,
    output flow_t                       flowtab_ebrr_sweep_flow,
    input  logic                        csr_sched_quantum_write_valid,
    input  flow_t                       csr_sched_quantum_write_flow,
    input  quantum_t                    csr_sched_quantum_write_value,
    input  flow_t                       csr_sched_quantum_read_flow,
    output quantum_t                    sched_csr_quantum_read_value
);

  localparam int MaxArrayBits = 4096;
  localparam int QuantumBankW = $clog2((NUM_FLOWS * QUANTUM_W + MaxArrayBits - 1) / MaxArrayBits);
  localparam int QuantumBanks = 1 << QuantumBankW;
  localparam int BankDepth = NUM_FLOWS / QuantumBanks;
  localparam int BankIndexW = $clog2(BankDepth);
  localparam int CreditWordW = CREDIT_W + 1;
  localparam int PhiWordW = QUANTUM_W + 1;
  localparam int EcWordW = RC_W + 1;

  typedef logic [BankIndexW-1:0] bank_index_t;

  function automatic logic round_behind(round_t round, round_t ec);
    round_t distance;
    distance = round - ec;
    return distance != '0 && !distance[RC_W-1];
  endfunction

  // configured quanta
  quantum_t csr_read_bank[QuantumBanks];
  quantum_t lookup_read_bank_s1[QuantumBanks];
  quantum_t lookup_quantum_s1;
  quantum_t select_read_bank_s3[QuantumBanks];
  flow_t select_flow_q;

  for (genvar bank = 0; bank < QuantumBanks; bank++) begin : g_quantum_bank
    quantum_t quantum_q[BankDepth];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int index = 0; index < BankDepth; index++) begin
          quantum_q[index] <= quantum_t'(QUANTUM_RESET);
        end
      end else begin
        for (int index = 0; index < BankDepth; index++) begin
          if (csr_sched_quantum_write_valid &&
              csr_sched_quantum_write_flow == flow_t'(bank * BankDepth + index)) begin
            quantum_q[index] <= csr_sched_quantum_write_value;
          end
        end
      end
    end

    assign csr_read_bank[bank] = quantum_q[bank_index_t'(csr_sched_quantum_read_flow)];
    assign lookup_read_bank_s1[bank] = quantum_q[bank_index_t'(ing_sched_lookup_flow_s1)];
    assign select_read_bank_s3[bank] = quantum_q[bank_index_t'(select_flow_q)];
  end

  if (QuantumBanks > 1) begin : g_quantum_select
    assign sched_csr_quantum_read_value =
        csr_read_bank[csr_sched_quantum_read_flow[FLOW_W-1:BankIndexW]];
    assign lookup_quantum_s1 = lookup_read_bank_s1[ing_sched_lookup_flow_s1[FLOW_W-1:BankIndexW]];
    assign flowtab_ebrr_select_quantum_s3 = select_read_bank_s3[select_flow_q[FLOW_W-1:BankIndexW]];
  end else begin : g_quantum_single
    assign sched_csr_quantum_read_value = csr_read_bank[0];
    assign lookup_quantum_s1 = lookup_read_bank_s1[0];
    assign flowtab_ebrr_select_quantum_s3 = select_read_bank_s3[0];
  end

  // per-flow flags
  logic [NUM_FLOWS-1:0] stale_q;
  logic [NUM_FLOWS-1:0] stale_d;
  logic [NUM_FLOWS-1:0] fresh_q;
  logic [NUM_FLOWS-1:0] fresh_d;

  // charge, written one cycle late
  logic charge_write_valid_q;
  flow_t charge_write_flow_q;
  credit_t credit_write_value_q;
  round_t ec_write_value_q;
  logic [CreditWordW-1:0] credit_write_word;
  credit_t select_held_credit_q;
  credit_t list_held_credit_q;
  logic [EcWordW-1:0] ec_write_word;

  // arrival lookup, read in s1 and used in s2
  logic lookup_charge_hit_s1;
  logic lookup_write_hit_s1;
  logic lookup_valid_q;
  flow_t lookup_flow_q;
  quantum_t lookup_quantum_q;
  logic lookup_forward_q;
  round_t lookup_forward_ec_q;
  credit_t lookup_forward_credit_q;
  logic [EcWordW+CreditWordW-1:0] arrival_word_s2;
  logic [EcWordW-1:0] arrival_ec_word_s2;
  logic [CreditWordW-1:0] arrival_credit_word_s2;
  credit_t arrival_credit_s2;
  logic arrival_ec_bad_s2;

  // lookahead read, issued in s2 for the third flow of the first occupied list, used a cycle later
  logic [CreditWordW-1:0] ahead_credit_word;
  logic [PhiWordW-1:0] ahead_phi_word;
  credit_t ahead_credit;
  quantum_t ahead_phi;
  logic ahead_credit_hit;
  logic ahead_phi_write_hit;
  logic ahead_phi_held_hit;
  logic ahead_repair_hit;
  logic ahead_forward_credit_q;
  credit_t ahead_forward_credit_value_q;
  logic ahead_forward_phi_q;
  quantum_t ahead_forward_phi_value_q;

  // release read, issued for the pick being registered and used when the pick is applied
  logic [PhiWordW-1:0] release_phi_word;
  logic release_phi_write_hit;
  logic release_phi_held_hit;
  logic release_forward_write_q;
  quantum_t release_forward_write_value_q;
  logic release_repair_hit;

  // words of the selected flow, registered in s2 and used in s3
  logic select_valid_q;
  flow_words_t select_words_q;
  logic select_fresh_d;
  logic select_fresh_q;
  logic select_credit_bad_s3;
  logic select_phi_bad_s3;
  logic select_fresh_s3;

  // damaged phi, rewritten from the configured quantum
  logic repair_found_s3;
  logic repair_valid_q;
  logic repair_valid_d;
  flow_t repair_flow_q;
  quantum_t repair_value_q;
  logic repair_write;
  logic phi_write_valid;
  flow_t phi_write_flow;
  quantum_t phi_write_value;
  logic phi_write_valid_q;
  flow_t phi_write_flow_q;
  quantum_t phi_write_value_q;

  // aging sweep
  flow_t sweep_flow_q;
  logic sweep_check_valid_q;
  flow_t sweep_check_flow_q;
  logic sweep_forward_q;
  round_t sweep_forward_ec_q;
  logic [EcWordW-1:0] sweep_ec_word;
  logic sweep_charge_hit;
  logic sweep_write_hit;
  round_t sweep_ec;
  logic sweep_used;
  logic sweep_bad;
  logic sweep_mark;

  // storage
  // C and phi are read a cycle ahead of the list place that takes them, and a second copy of phi
  // serves the release. The arrival copy of EC holds C beside it.
  ro_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(CreditWordW)
  ) u_credit_ram (
      .clk  (clk),
      .re   (1'b1),
      .raddr(alist_flowtab_ahead_flow_s2),
      .rdata(ahead_credit_word),
      .we   (charge_write_valid_q),
      .waddr(charge_write_flow_q),
      .wmask('1),
      .wdata(credit_write_word)
  );

  ro_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(PhiWordW)
  ) u_phi_ram (
      .clk  (clk),
      .re   (1'b1),
      .raddr(alist_flowtab_ahead_flow_s2),
      .rdata(ahead_phi_word),
      .we   (phi_write_valid_q),
      .waddr(phi_write_flow_q),
      .wmask('1),
      .wdata({^phi_write_value_q, phi_write_value_q})
  );

  ro_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(PhiWordW)
  ) u_phi_release_ram (
      .clk  (clk),
      .re   (ebrr_flowtab_release_pick_valid),
      .raddr(ebrr_flowtab_release_pick_flow),
      .rdata(release_phi_word),
      .we   (phi_write_valid_q),
      .waddr(phi_write_flow_q),
      .wmask('1),
      .wdata({^phi_write_value_q, phi_write_value_q})
  );

  // two copies of EC give the activation and the sweep a read port each
  ro_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(EcWordW + CreditWordW)
  ) u_ec_ram (
      .clk  (clk),
      .re   (ing_sched_lookup_valid_s1),
      .raddr(ing_sched_lookup_flow_s1),
      .rdata(arrival_word_s2),
      .we   (charge_write_valid_q),
      .waddr(charge_write_flow_q),
      .wmask('1),
      .wdata({credit_write_word, ec_write_word})
  );

  ro_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(EcWordW)
  ) u_ec_sweep_ram (
      .clk  (clk),
      .re   (1'b1),
      .raddr(sweep_flow_q),
      .rdata(sweep_ec_word),
      .we   (charge_write_valid_q),
      .waddr(charge_write_flow_q),
      .wmask('1),
      .wdata(ec_write_word)
  );

  // The charge is written a cycle late from flops, because the charge result and its parity
  // arrive too late for the macro pins. Every reader forwards the charge and the held write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_write_valid_q <= 1'b0;
    end else begin
      charge_write_valid_q <= ebrr_flowtab_charge_valid_s2;
    end
  end

  // The selection and the lists take the held credit from copies of their own, because the write
  // register's fanout would sit at the start of the charge loop.
  always_ff @(posedge clk) begin
    if (ebrr_flowtab_charge_valid_s2) begin
      charge_write_flow_q <= ebrr_flowtab_charge_flow_s2;
      credit_write_value_q <= ebrr_flowtab_charge_credit_s2;
      select_held_credit_q <= ebrr_flowtab_charge_credit_s2;
      list_held_credit_q <= ebrr_flowtab_charge_credit_s2;
      ec_write_value_q <= ebrr_flowtab_charge_ec_s2;
    end
  end

  assign credit_write_word = {^credit_write_value_q, credit_write_value_q};
  assign ec_write_word = {^ec_write_value_q, ec_write_value_q};
  assign flowtab_alist_held_credit = list_held_credit_q;

  // arrival: EC, stale and the fresh decision
  assign lookup_charge_hit_s1 = ebrr_flowtab_charge_valid_s2 &&
                                ebrr_flowtab_charge_flow_s2 == ing_sched_lookup_flow_s1;
  assign lookup_write_hit_s1 = charge_write_valid_q && charge_write_flow_q == ing_sched_lookup_flow_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
      lookup_flow_q <= '0;
      lookup_forward_q <= 1'b0;
    end else begin
      lookup_valid_q <= ing_sched_lookup_valid_s1;
      if (ing_sched_lookup_valid_s1) begin
        lookup_flow_q <= ing_sched_lookup_flow_s1;
        lookup_forward_q <= lookup_charge_hit_s1 || lookup_write_hit_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ing_sched_lookup_valid_s1) begin
      lookup_quantum_q <= lookup_quantum_s1;
      lookup_forward_ec_q <= lookup_charge_hit_s1 ? ebrr_flowtab_charge_ec_s2 : ec_write_value_q;
      lookup_forward_credit_q <= lookup_charge_hit_s1 ? ebrr_flowtab_charge_credit_s2 :
                                 credit_write_value_q;
    end
  end

  assign arrival_ec_word_s2 = arrival_word_s2[EcWordW-1:0];
  assign arrival_credit_word_s2 = arrival_word_s2[EcWordW+:CreditWordW];

  assign flowtab_ebrr_arrival_ec_s2 = lookup_forward_q ? lookup_forward_ec_q :
                                      arrival_ec_word_s2[RC_W-1:0];
  assign arrival_ec_bad_s2 = !lookup_forward_q && !stale_q[lookup_flow_q] && ^arrival_ec_word_s2;

  // a damaged EC starts the flow afresh, which keeps the credit bound
  assign flowtab_ebrr_arrival_fresh_s2 = stale_q[lookup_flow_q] || arrival_ec_bad_s2 ||
                                         round_behind(
      ebrr_flowtab_round, flowtab_ebrr_arrival_ec_s2
  );
  assign flowtab_ebrr_arrival_parity_error_s2 = lookup_valid_q && arrival_ec_bad_s2;

  // an activated flow takes its phi from the quantum that the activation writes
  assign arrival_credit_s2 = lookup_forward_q ? lookup_forward_credit_q :
                            credit_t'(arrival_credit_word_s2[CREDIT_W-1:0]);
  assign flowtab_ebrr_arrival_words_s2 = '{
          credit: arrival_credit_s2,
          credit_held: 1'b0,
          credit_bad: !lookup_forward_q && ^arrival_credit_word_s2,
          phi: lookup_quantum_q,
          phi_bad: 1'b0
      };

  // lookahead read with the writes that it misses: the held charge write, the phi write of its
  // cycle and the held one, and a pending phi rewrite
  assign ahead_credit_hit = charge_write_valid_q &&
                            charge_write_flow_q == alist_flowtab_ahead_flow_s2;
  assign ahead_phi_write_hit = phi_write_valid && phi_write_flow == alist_flowtab_ahead_flow_s2;
  assign ahead_phi_held_hit = phi_write_valid_q && phi_write_flow_q == alist_flowtab_ahead_flow_s2;
  assign ahead_repair_hit = repair_valid_q && repair_flow_q == alist_flowtab_ahead_flow_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_forward_credit_q <= 1'b0;
      ahead_forward_phi_q <= 1'b0;
    end else begin
      ahead_forward_credit_q <= ahead_credit_hit;
      ahead_forward_phi_q <= ahead_phi_write_hit || ahead_phi_held_hit || ahead_repair_hit;
    end
  end

  always_ff @(posedge clk) begin
    ahead_forward_credit_value_q <= credit_write_value_q;
    if (ahead_phi_write_hit) begin
      ahead_forward_phi_value_q <= phi_write_value;
    end else if (ahead_phi_held_hit) begin
      ahead_forward_phi_value_q <= phi_write_value_q;
    end else begin
      ahead_forward_phi_value_q <= repair_value_q;
    end
  end

  assign ahead_credit = ahead_forward_credit_q ? ahead_forward_credit_value_q :
                        credit_t'(ahead_credit_word[CREDIT_W-1:0]);
  assign ahead_phi = ahead_forward_phi_q ? ahead_forward_phi_value_q :
                     ahead_phi_word[QUANTUM_W-1:0];
  assign flowtab_alist_ahead_words_s2 = '{
          credit: ahead_credit,
          credit_held: 1'b0,
          credit_bad: !ahead_forward_credit_q && ^ahead_credit_word,
          phi: ahead_phi,
          phi_bad: !ahead_forward_phi_q && ^ahead_phi_word
      };

  // release read with the phi write of its cycle and a pending rewrite of the released flow
  assign release_phi_write_hit = phi_write_valid && phi_write_flow == ebrr_flowtab_release_pick_flow;
  assign release_phi_held_hit = phi_write_valid_q &&
                                phi_write_flow_q == ebrr_flowtab_release_pick_flow;
  assign release_repair_hit = repair_valid_q && repair_flow_q == ebrr_flowtab_release_flow_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_forward_write_q <= 1'b0;
    end else if (ebrr_flowtab_release_pick_valid) begin
      release_forward_write_q <= release_phi_write_hit || release_phi_held_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (ebrr_flowtab_release_pick_valid) begin
      release_forward_write_value_q <= release_phi_write_hit ? phi_write_value : phi_write_value_q;
    end
  end

  // a released flow is fresh, so its C is not used
  always_comb begin
    flowtab_ebrr_release_words_s2 = '{
        credit: '0,
        credit_held: 1'b0,
        credit_bad: 1'b0,
        phi: release_phi_word[QUANTUM_W-1:0],
        phi_bad: ^release_phi_word
    };
    if (release_forward_write_q) begin
      flowtab_ebrr_release_words_s2.phi = release_forward_write_value_q;
      flowtab_ebrr_release_words_s2.phi_bad = 1'b0;
    end
    if (release_repair_hit) begin
      flowtab_ebrr_release_words_s2.phi = repair_value_q;
      flowtab_ebrr_release_words_s2.phi_bad = 1'b0;
    end
  end

  // selection, its words registered in s2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      select_flow_q  <= '0;
    end else begin
      select_valid_q <= ebrr_flowtab_select_valid_s2;
      if (ebrr_flowtab_select_valid_s2) begin
        select_flow_q <= ebrr_flowtab_select_flow_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ebrr_flowtab_select_valid_s2) begin
      select_words_q <= alist_flowtab_select_words_s2;
      select_fresh_q <= select_fresh_d;
    end
  end

  // The fresh flag of the selected flow is looked up in s2, because a lookup by select_flow_q
  // sits in front of the charge. The selected flow comes late, so the lookup is keyed by the head
  // of the first occupied list. An activated or released flow taken instead is caught by the terms
  // below, and a requeued flow is never fresh.
  always_comb begin
    if (ebrr_flowtab_activate_valid_s2 &&
        ebrr_flowtab_activate_flow_s2 == ebrr_flowtab_select_flow_s2) begin
      select_fresh_d = flowtab_ebrr_arrival_fresh_s2;
    end else if (ebrr_flowtab_release_queued_s2 &&
                 ebrr_flowtab_release_flow_s2 == ebrr_flowtab_select_flow_s2) begin
      select_fresh_d = 1'b1;
    end else if (select_valid_q && select_flow_q == ebrr_flowtab_select_flow_s2) begin
      select_fresh_d = 1'b0;
    end else begin
      select_fresh_d = alist_flowtab_head_selected_s2 && fresh_q[alist_flowtab_head_flow_s2];
    end
  end

  assign select_fresh_s3 = select_fresh_q;
  assign select_credit_bad_s3 = !select_fresh_s3 && select_words_q.credit_bad;
  assign select_phi_bad_s3 = select_words_q.phi_bad;

  // a re-enqueued flow passed straight through takes its C from the held charge write
  assign flowtab_ebrr_select_credit_s3 = select_words_q.credit_held ? select_held_credit_q :
                                         select_words_q.credit;
  assign flowtab_ebrr_select_phi_s3 = select_words_q.phi;

  // a damaged credit is replaced by a full quantum
  assign flowtab_ebrr_select_fresh_s3 = select_fresh_s3 || select_credit_bad_s3;
  assign flowtab_ebrr_select_parity_error_s3 = select_valid_q &&
                                               (select_credit_bad_s3 || select_phi_bad_s3);
  assign flowtab_ebrr_select_phi_bad_s3 = select_valid_q && select_phi_bad_s3;

  // The rewrite of a damaged phi waits for a cycle without an activation, and reads forward it
  // until then. A second damaged phi found meanwhile is rewritten after its next selection, and
  // an activation of the flow drops the rewrite, since it writes phi itself.
  assign repair_found_s3 = flowtab_ebrr_select_phi_bad_s3 && !repair_valid_q;
  assign repair_write = repair_valid_q && !ebrr_flowtab_activate_valid_s2;

  always_comb begin
    repair_valid_d = repair_valid_q;
    if (repair_write ||
        (ebrr_flowtab_activate_valid_s2 && ebrr_flowtab_activate_flow_s2 == repair_flow_q)) begin
      repair_valid_d = 1'b0;
    end
    if (repair_found_s3) begin
      repair_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_valid_q <= 1'b0;
      repair_flow_q  <= '0;
    end else begin
      repair_valid_q <= repair_valid_d;
      if (repair_found_s3) begin
        repair_flow_q <= select_flow_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (repair_found_s3) begin
      repair_value_q <= flowtab_ebrr_select_quantum_s3;
    end
  end

  assign flowtab_ebrr_repair_busy = repair_valid_q;

  assign phi_write_valid = ebrr_flowtab_activate_valid_s2 || repair_write;

  // The phi copies are written a cycle late from flops, as the charge is, because the activation
  // decides the write late for the macro pins. Every phi read forwards the held write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phi_write_valid_q <= 1'b0;
    end else begin
      phi_write_valid_q <= phi_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (phi_write_valid) begin
      phi_write_flow_q  <= phi_write_flow;
      phi_write_value_q <= phi_write_value;
    end
  end
  assign phi_write_flow = ebrr_flowtab_activate_valid_s2 ? ebrr_flowtab_activate_flow_s2 :
                          repair_flow_q;
  assign phi_write_value = ebrr_flowtab_activate_valid_s2 ? lookup_quantum_q : repair_value_q;

  // aging sweep, one flow per cycle
  assign sweep_charge_hit = ebrr_flowtab_charge_valid_s2 &&
                            ebrr_flowtab_charge_flow_s2 == sweep_flow_q;
  assign sweep_write_hit = charge_write_valid_q && charge_write_flow_q == sweep_flow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_flow_q <= '0;
      sweep_check_valid_q <= 1'b0;
      sweep_check_flow_q <= '0;
      sweep_forward_q <= 1'b0;
    end else begin
      sweep_flow_q <= sweep_flow_q + 1'b1;
      sweep_check_valid_q <= 1'b1;
      sweep_check_flow_q <= sweep_flow_q;
      sweep_forward_q <= sweep_charge_hit || sweep_write_hit;
    end
  end

  always_ff @(posedge clk) begin
    sweep_forward_ec_q <= sweep_charge_hit ? ebrr_flowtab_charge_ec_s2 : ec_write_value_q;
  end

  assign sweep_ec = sweep_forward_q ? sweep_forward_ec_q : sweep_ec_word[RC_W-1:0];
  assign sweep_used = sweep_check_valid_q && ebrr_flowtab_flow_idle[sweep_check_flow_q] &&
                      !stale_q[sweep_check_flow_q];
  assign sweep_bad = !sweep_forward_q && ^sweep_ec_word;
  assign sweep_mark = sweep_used && (sweep_bad || round_behind(ebrr_flowtab_round, sweep_ec));
  assign flowtab_ebrr_sweep_parity_error = sweep_used && sweep_bad;
  assign flowtab_ebrr_sweep_flow = sweep_check_flow_q;

  // flag updates
  always_comb begin
    stale_d = stale_q;
    fresh_d = fresh_q;
    if (sweep_mark) begin
      stale_d[sweep_check_flow_q] = 1'b1;
    end
    if (ebrr_flowtab_charge_valid_s2) begin
      stale_d[ebrr_flowtab_charge_flow_s2] = 1'b0;
    end
    if (select_valid_q) begin
      fresh_d[select_flow_q] = 1'b0;
    end
    if (ebrr_flowtab_activate_valid_s2) begin
      fresh_d[ebrr_flowtab_activate_flow_s2] = flowtab_ebrr_arrival_fresh_s2;
    end

    // a released flow starts from a full quantum, at its selection or at its next activation
    if (ebrr_flowtab_release_valid_s2) begin
      if (ebrr_flowtab_release_queued_s2) begin
        fresh_d[ebrr_flowtab_release_flow_s2] = 1'b1;
      end else begin
        stale_d[ebrr_flowtab_release_flow_s2] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '1;
      fresh_q <= '0;
    end else begin
      stale_q <= stale_d;
      fresh_q <= fresh_d;
    end
  end

endmodule
