Turbo interleaver
=================

The turbo interleaver gives the eight SISOs their memory row and lane at
every step. ``abj_turbo_qpp`` generates the QPP addresses with adders and
conditional subtracts, and two instances of ``abj_turbo_net``, a
three-stage butterfly, move the eight lanes of a memory word between the
memory and the SISOs. ``abj_turbo_il`` wraps the three around a memory with
one cycle of read latency. The turbo control can instantiate the wrapper or
the three parts.

Bank mapping
------------

With M = K/8, lane b of memory row r holds natural position b·M + r, so a
row is one 64-bit word of eight 8-bit extrinsic values. SISO j runs segment
j, and at step t of a pass it handles step t + j·M of its decoder's order.

* Decoder 1 reads natural positions t + j·M. They all lie in row t, SISO j
  in lane j.
* Decoder 2 reads π(t + j·M). Because K = 8M, π(t + j·M) ≡ π(t) (mod M), so
  the eight positions lie in row π(t) mod M. SISO j is in lane
  q_j = (q0 + a·j + b·j²) mod 8 with q0 = π(t) div M,
  a = (f1 + 2·f2·t) mod 8 and b = (f2·M) mod 8.

The map j → q_j is a permutation of the eight lanes. f1 is odd and f2 even
for every LTE size, so a is odd and b even. Then q_(j+4) ≡ q_j + 4 (mod 8) and
q_(j+2) ≡ q_j + 2 (mod 4), and q_j ≡ q0 + j (mod 2). Bit k of q_j is bit k
of j flipped by a function of the lower bits of j. The eight accesses of a
step therefore always hit eight different lanes of one row, in both
decoders, and there is no bank conflict and no stall. ``make turbo-clique``
checks this for every LTE size, and the ``turbo_il_*`` tests check in every
cycle that the eight banks differ. Each pass reads every row exactly once.

Address generation
------------------

``abj_turbo_qpp`` keeps π in mixed radix, as (lane, row) with
π = lane·M + row and row < M. Row and lane then come out without a
division, and an addition modulo K is a 10-bit add with a conditional
subtract of M, plus a 3-bit add of the lanes with the carry. There is no
multiplier.

* The fetch pointer steps backward inside a window:
  π(t − 1) = π(t) − d(t) and d(t − 1) = d(t) − 2·f2, where
  d(t) = π(t) − π(t − 1). a(t) steps by 2·f2 mod 8.
* A walker runs forward one step per cycle, π(t + 1) = π(t) + g(t) and
  g(t + 1) = g(t) + 2·f2, up to the highest step of the next window. A
  window of 32 steps takes 32 fetch cycles and the next window starts at
  most 32 steps further on, so the walker arrives exactly when the last
  step of the current window is fetched, also with no gap between fetches.
  At that step the fetch pointer loads the walker, which then walks on to
  the following window.
* The results of a pass come in forward order, window after window, so a
  third pointer walks forward from step 0 and needs no buffer of fetched
  steps.

Setup converts f1 and f2 to mixed radix by three restoring subtracts of 4M,
2M and M, forms 2·f2 and f1 + f2, and walks from step 0 to the highest step
of window 0 (at most 31 steps). The values at that step are kept, and the
pointers return to them after the last fetch of a pass, so the next pass of
the same decoder needs no new setup.

.. list-table:: Setup time, from the cycle of ``start_i`` to ``ready_o``
   :header-rows: 1

   * - Start
     - Cycles
   * - decoder 1
     - 1
   * - decoder 2, same K, f1 and f2 as the last completed decoder-2 setup
     - 1
   * - decoder 2, other values
     - 6 + min(31, M − 1), at most 37

Decoder 1 takes its rows straight from the step numbers and uses the
identity control (q0 = 0, a = 1, b = 0).

.. list-table:: ``abj_turbo_qpp`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``start_i``, ``k_i``, ``m_i``, ``f1_i``, ``f2_i``, ``interleaved_i``
     - in
     - setup, sampled in the cycle of ``start_i`` (``interleaved_i`` selects decoder 2)
   * - ``ready_o``
     - out
     - setup done, stays high until the next ``start_i``
   * - ``fetch_valid_i``, ``fetch_step_i``, ``fetch_first_i``
     - in
     - one fetch step, windows in order, each from its highest step down,
       with ``fetch_first_i`` set on the first fetch of each window (its
       highest step)
   * - ``rd_valid_o``, ``rd_row_o``, ``rd_ctrl_o``
     - out
     - row and lane control of the fetch, one cycle later
   * - ``wr_valid_i``, ``wr_step_i``
     - in
     - one result step, steps 0 to M − 1 in forward order
   * - ``wr_valid_o``, ``wr_row_o``, ``wr_ctrl_o``
     - out
     - row and lane control of the result, one cycle later

``rd_ctrl_o`` and ``wr_ctrl_o`` are ``abj_turbo_il_pkg::lane_ctrl_t``
(q0, a and b, 3 bits each). A new ``start_i`` must wait for the last result
of the pass before it, because it restarts the write pointer. Assertions in
``abj_turbo_qpp`` check the order of fetches and results (``fetch_order_a``,
``write_order_a``, ``write_range_a``), the walker's arrival
(``walker_in_time_a``, ``walker_bound_a``) and that every lane control is a
permutation (``read_lanes_a``, ``write_lanes_a``).

Networks
--------

``abj_turbo_net`` is a butterfly of three stages of four 2x2 switches,
parameter ``Width`` bits per lane. Stage k exchanges lanes that differ in
bit k. With ``Scatter`` = 1 (write side, SISO j to lane q_j) the stages run
bit 0, 1, 2, and with ``Scatter`` = 0 (read side, lane q_j to SISO j) they
run bit 2, 1, 0 with the same settings, so the read network is the inverse
of the write network.

Because bit k of q_j is bit k of j flipped by a function of the lower bits
of j, stage k applies exactly that flip. The flips are bits of q_0 to q_3:

* stage 0 uses bit 0 of q0 as one setting for all four switches
* stage 1 uses bit 1 of q_0 and q_1, chosen by the lane of the value
* stage 2 uses bit 2 of q_0 to q_3, chosen by the lane of the value

The network computes q_1 = q0 + a + b, q_2 = q0 + 2a + 4b and
q_3 = q0 + 3a + b (3-bit adds) from the control every cycle and places the
seven flips by lane. It has no state. The read network carries La (8 bits),
and the write network carries Le and the hard decision (9 bits), so the
two hold 3 × 8 × (8 + 9) = 408 2:1 mux bits besides the decode.

.. list-table:: ``abj_turbo_il`` timing
   :header-rows: 1

   * - Cycle
     - Read side
     - Write side
   * - 0
     - fetch request of the SISOs
     - result of the SISOs (SISO order)
   * - 1
     - ``mem_re_o``, ``mem_raddr_o``
     - ``mem_we_o``, ``mem_waddr_o``, ``mem_wdata_o`` (lane order)
   * - 2
     - ``mem_rdata_i`` through the read network
     -
   * - 3
     - ``read_valid_o``, ``read_data_o`` (SISO order)
     -

Collision analysis
------------------

``make turbo-clique`` runs ``scripts/turbo_clique.py`` over all 188 sizes of
36.212 Table 5.1.3-3. It follows "Architecture for Collision-Free
Communication Using Relaxation Technique": section 4.1 for the conflict
graph and its clique test, section 4.2 for the mapping onto a network of a
library (barrel shifter, butterfly), and section 4.3 for relaxation. The
script fails when a size is not conflict-free or not routable.

* Conflict graph. Every step of both decoders links its eight positions. Each
  row of the adjacency matrix has at most 8 entries (P = 8), so no clique of
  9 accesses exists and an in-place mapping is possible for every size. The
  graph is in fact M separate cliques of 8, one per memory row, because
  both decoders access whole rows.
* Mapping. With bank = position div M and row = position mod M, the eight
  accesses of every step are in eight banks and in one row.
* Routing. Every lane map of decoder 2 is one of the 4,096 maps of the
  butterfly in both directions, and the decode of (q0, a, b) above sets it.
  The 512 control values reach all 128 switch patterns of the network.
* Relaxation. No size needs an added switch, so the networks have none.
* Barrel shifter. A rotation of the eight lanes serves a size when
  q_j = q0 + j at every step. That holds when f1 ≡ 1 (mod 4),
  f2 ≡ 0 (mod 4) and f1 + f2·M ≡ 1 (mod 8), which is true for 24 sizes:
  112, 144, 168, 272, 416, 480, 576, 768, 800, 832, 864, 992, 1600, 1856,
  1984, 2016, 2240, 2432, 3520, 3584, 3648, 4480, 4608 and 5760.
* Table 2 of the reference lists 9 sizes for P = 8. All of them are in our
  list, and our list has 15 more: 112, 144, 168, 272, 576, 768, 832, 864,
  992, 1856, 1984, 2016, 2432, 3648 and 5760. The reference does not give
  the mapping behind its list, so we do not explain the difference further.

The barrel shifter would serve only 24 of 188 sizes, and the butterfly
serves all of them at the same switch count per stage.

Verification
------------

* ``turbo_il_small``, ``turbo_il_mid`` and ``turbo_il_large``
  (``dv/turbo_il``) run every LTE size with K up to 1024, up to 4096 and
  above 4096. For each size they run a full setup, two passes of decoder 2,
  a pass of decoder 1, a decoder-2 pass cut short and a decoder-2 pass after
  a setup-free start. Fetches follow the window schedule with no gap, and
  results follow each window after a random lag. Every cycle the testbench
  compares the row and the eight banks with π computed directly, checks
  that the banks differ, and checks the data through both networks against
  a memory model whose values carry their lane number.
* ``formal/abj_turbo_net.sby`` proves, for every control value and every
  data word, that both directions deliver a permutation, that the read
  network undoes the write network, and that a QPP control (a odd, b even)
  gives exactly q_j. ``formal_sva_turbo_net`` runs the same properties as
  concurrent assertions over all 512 control values in simulation.
