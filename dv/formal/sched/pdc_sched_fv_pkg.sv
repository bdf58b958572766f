// =============================================================================
// pdc_sched_fv_pkg.sv : settings and derived bounds of the age proof
// =============================================================================

package pdc_sched_fv_pkg;

  // ===========================================================================
  // Harness settings
  // ===========================================================================

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned AgeLimit = 1;
  localparam int unsigned FairWindow = 1;
  localparam int unsigned WriteBurstLimit = 1;
  localparam int unsigned TurnClocks = 2;
  localparam int unsigned RunClocks = 2;

  // ===========================================================================
  // Service of one age holder, first to last clock of its reservation
  // ===========================================================================

  // Each command of the holder waits up to FairWindow clocks for legality and
  // three clocks for the tables, because stage 1 skips a bank sent a command
  // in the two clocks before. Past the grant lag the bank only moves from
  // another open row to closed to the holder's row, so the service is split
  // into three phases that follow each other once each.
  localparam int unsigned CommandClocks = FairWindow + 3;
  localparam int unsigned GrantLag = 3;
  localparam int unsigned RowRun = RunClocks + 3;
  localparam int unsigned MissPhase = RowRun + CommandClocks;
  localparam int unsigned ClosedPhase = CommandClocks;

  // In the hit phase a read holder's dependency keeps both directions
  // claiming, so the modes take turns of TurnClocks + 1 clocks. Stage 1 has
  // two clocks of each turn whose choice stage 2 still makes in that turn.
  // One command can lose both, the dependency WRITE to a fairness clock and
  // a row hit that another entry sends to the bank before the run is done,
  // and the holder's CAS to a fairness clock and the clock in which its
  // dependency clears. The WRITE then issues after the last clock of a write
  // turn and four turns, and the CAS after three more turns. The holder keeps
  // the bank in the clock of its CAS.
  localparam int unsigned TurnLength = TurnClocks + 1;
  localparam int unsigned HitPhase = 1 + 4 * TurnLength + 3 * TurnLength + 1;
  localparam int unsigned HolderService = GrantLag + MissPhase + ClosedPhase + HitPhase;

  // ===========================================================================
  // Grants
  // ===========================================================================

  // A release reaches the bank flags of the entries two clocks later, and the
  // offer is registered, so the head of a queue in the released bank is
  // granted in the third clock without a holder.
  localparam int unsigned GrantGap = 3;

  // Between two events of one queue with an expired entry (its grant, or its
  // oldest expired entry leaving), the other queue takes the rank while the
  // new head is not yet offered, and once more in the two clocks after that
  // holder's release if it held the head's bank, since the stale bank flag
  // hides the head. It can win one contest on the turn, which may again be
  // followed by a grant in the hidden clocks. The next contest goes to the
  // queue.
  localparam int unsigned OtherGrants = 4;

  // ===========================================================================
  // Age bound
  // ===========================================================================

  // An entry expires in its (AgeLimit + 1)-th clock. Each entry ahead of it
  // in its queue, and the entry itself, then leaves once, by a grant and its
  // service or as a row hit, and the other queue takes at most OtherGrants
  // grants before each. Every holder is served within HolderService. Every
  // stretch without a holder ends within GrantGap clocks in a grant or in the
  // clock in which the oldest expired entry of the queue leaves.
  localparam int unsigned Holders = QueueDepth * (OtherGrants + 1);
  localparam int unsigned Stretches = Holders + QueueDepth + 1;
  localparam int unsigned AgeBound = AgeLimit + Holders * HolderService +
      Stretches * GrantGap + QueueDepth;

endpackage
