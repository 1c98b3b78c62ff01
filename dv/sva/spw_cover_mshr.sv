module spw_cover_mshr #(
    parameter MSHRS = 32,
    parameter PARK = 64,
    parameter PAYLOADS = 4,
    parameter WB_PEND = 8,
    parameter ST_W = 3,
    parameter [ST_W-1:0] RD_WAIT = 0,
    parameter [ST_W-1:0] RD_SENT = 2,
    parameter MSHR_W = $clog2(MSHRS),
    parameter PARK_W = $clog2(PARK),
    parameter PAYLOAD_W = $clog2(PAYLOADS),
    parameter CNT_W = MSHR_W + 1
) (
    input wire clk,
    input wire rst_n,
    input wire epoch_adv,
    input wire [MSHRS-1:0] m_valid,
    input wire [ST_W-1:0] m_state[0:MSHRS-1],
    input wire [32:0] m_line[0:MSHRS-1],
    input wire [2:0] m_epoch[0:MSHRS-1],
    input wire [CNT_W:0] mshr_count,
    input wire [PARK_W:0] park_used,
    input wire [PAYLOAD_W:0] pay_used,
    input wire t_park_valid,
    input wire t_park_on_set,
    input wire t_park_store,
    input wire [MSHR_W-1:0] t_park_mshr,
    input wire [2:0] t_park_epoch,
    input wire grant_setpark,
    input wire [WB_PEND-1:0] wb_pend_valid,
    input wire [34*WB_PEND-1:0] wb_pend_block
);

  // flops start from random state and only settle at the first reset edge
  bit armed;
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // set-parked groups
  int set_parked;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) set_parked <= 0;
    else set_parked <= set_parked + int'(t_park_valid && t_park_on_set) - int'(grant_setpark);

  logic fill_in_flight;
  logic read_held_by_write;
  always_comb begin
    fill_in_flight = 1'b0;
    read_held_by_write = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      if (m_valid[i] && m_state[i] == RD_SENT) fill_in_flight = 1'b1;
      for (int j = 0; j < WB_PEND; j++)
        if (m_valid[i] && m_state[i] == RD_WAIT && wb_pend_valid[j]
            && wb_pend_block[j*34+1+:33] == m_line[i])
          read_held_by_write = 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  // corner cases
  acquire_fill_in_flight: cover property (disable iff (!rst_n || !armed) epoch_adv && fill_in_flight);
  store_parked_on_fill: cover property (disable iff (!rst_n || !armed)
    t_park_valid && t_park_store && !t_park_on_set);

  // design review cases
  dr8_read_held_by_write: cover property (disable iff (!rst_n || !armed) read_held_by_write);
  dr9_acquire_over_set_park: cover property (disable iff (!rst_n || !armed) epoch_adv && set_parked != 0);
  r2_2_set_park_all_mshrs_taken: cover property (disable iff (!rst_n || !armed)
    set_parked != 0 && mshr_count == MSHRS);
  r2_3_store_parks_across_acquire: cover property (disable iff (!rst_n || !armed)
    t_park_valid && t_park_store && !t_park_on_set && t_park_epoch != m_epoch[t_park_mshr]);

  // full queues
  all_mshrs_busy: cover property (disable iff (!rst_n || !armed) &m_valid);
  park_pool_full: cover property (disable iff (!rst_n || !armed) park_used == PARK);
  payload_slots_full: cover property (disable iff (!rst_n || !armed) pay_used == PAYLOADS);

  // parking
  load_parked_on_set: cover property (disable iff (!rst_n || !armed)
    t_park_valid && t_park_on_set && !t_park_store);
endmodule
