// ebt_bitmap_rr_props: properties of ebt_bitmap_rr, proved by SymbiYosys and bound in
//           simulation.
// Function: a shadow bitmap kept from the ports holds every requester set and not yet
//           cleared or granted. A new grant names a requester set when it was chosen (never
//           one that was not set, nor one granted twice without being set again), the grant
//           holds while stalled, and fairness: a requester that stays in the shadow is granted
//           before N + Ways other new grants. Not before N: the next non-empty word is found
//           a cycle ahead, so a requester set in that cycle in a word the search then skips
//           waits one more pass of the current word. One clocked expression per property.
// Latency:  checker only. A grant becomes visible one cycle after the edge that cleared its
//           bit, so the shadow drops a granted bit one cycle late, unless the bit was set
//           again at the edge of the grant (set wins over clear in the cell).
// Handshakes: observes set, clear and grant_valid/grant_ready.
module ebt_bitmap_rr_props #(
  parameter  int unsigned N         = 1024,
  parameter  int unsigned Ways      = 32,
  localparam int unsigned IdxW      = (N <= 2) ? 1 : $clog2(N),
  localparam int unsigned WayN      = (N < Ways) ? N : Ways,
  localparam int unsigned FairBound = N + WayN,
  localparam int unsigned CntW      = $clog2(FairBound + 1) + 1
) (
  input logic            clk,
  input logic            rst_n,
  input logic            set_valid,
  input logic [IdxW-1:0] set_idx,
  input logic            clr_valid,
  input logic [IdxW-1:0] clr_idx,
  input logic            grant_valid,
  input logic            grant_ready,
  input logic [IdxW-1:0] grant_idx
);

  logic [   N-1:0] shadow;  // set, and not cleared or granted since
  logic            stalled_d1;  // grant held and not taken in the previous cycle
  logic [IdxW-1:0] grant_idx_d1;
  logic            set_valid_d1;
  logic [IdxW-1:0] set_idx_d1;
  logic [   N-1:0] shadow_d1;
  logic            new_grant_d1;
  logic            set_valid_d2;
  logic [IdxW-1:0] set_idx_d2;
  logic            new_grant;  // a grant shown for the first time this cycle
  logic            regrant;  // the same requester shown last cycle, not set again since
  logic            grant_live;  // the new grant's requester was set when it was chosen

  // A grant shown in cycle k was chosen in cycle k-1 from the bitmap of that cycle: the
  // shadow of cycle k-1 less the grant shown in cycle k-1 (chosen in k-2), which the shadow
  // drops only at the next edge, unless it was set again in cycle k-2.
  assign new_grant = grant_valid && !stalled_d1;
  assign regrant    = new_grant_d1 && (grant_idx_d1 == grant_idx)
                      && !(set_valid_d2 && (set_idx_d2 == grant_idx));
  assign grant_live = shadow_d1[grant_idx] && !regrant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_d1   <= 1'b0;
      set_valid_d1 <= 1'b0;
      set_valid_d2 <= 1'b0;
      new_grant_d1 <= 1'b0;
      shadow_d1    <= '0;
    end else begin
      stalled_d1   <= grant_valid && !grant_ready;
      set_valid_d1 <= set_valid;
      set_valid_d2 <= set_valid_d1;
      new_grant_d1 <= new_grant;
      shadow_d1    <= shadow;
    end
  end

  always_ff @(posedge clk) begin
    grant_idx_d1 <= grant_idx;
    set_idx_d1   <= set_idx;
    set_idx_d2   <= set_idx_d1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (set_valid && (int'(set_idx) == i)) begin
          shadow[i] <= 1'b1;
        end else if (clr_valid && (int'(clr_idx) == i)) begin
          shadow[i] <= 1'b0;
        end else if (new_grant && (int'(grant_idx) == i)
                     && !(set_valid_d1 && (set_idx_d1 == grant_idx))) begin
          shadow[i] <= 1'b0;
        end
      end
    end
  end

  p_granted_live :
  assert property (@(posedge clk) !rst_n || !new_grant || grant_live);
  p_stable :
  assert property (@(posedge clk) !rst_n || !stalled_d1 || (grant_valid &&
    grant_idx == grant_idx_d1));

  // Fairness: new grants to others while requester r stays in the shadow; saturating.
  for (genvar r = 0; r < N; r++) begin : g_fair
    logic [CntW-1:0] wait_grants;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_grants <= '0;
      end else if (!shadow[r] || (new_grant && (int'(grant_idx) == r))) begin
        wait_grants <= '0;
      end else if (new_grant && (wait_grants != '1)) begin
        wait_grants <= wait_grants + 1'b1;
      end
    end
    p_fair :
    assert property (@(posedge clk) !rst_n || (wait_grants < CntW'(FairBound)));
  end

endmodule
