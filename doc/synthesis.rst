Synthesis
=========

``make synth`` reads each build with Yosys (``read_slang``), maps it to the
ASAP7 RVT cells at the slow corner with buffering for the platform's driver
and load, and times it with OpenSTA at 1739 ps on ``clk`` and on every
``adc_clk``. Clocks are ideal and nothing is placed, so the figures are an
early check of logic depth, not sign-off. Reset pins and the asynchronous
acknowledges are not timed, for the reasons given in ``syn/rsl_top.sdc``.

Results
-------

These figures come from one ``make synth`` run of the complete design,
calibration included.

========== ========= ============ ================= ====================
build      cells     area (um^2)  worst slack clk   worst slack adc_clk
========== ========= ============ ================= ====================
small      144,308   19,591       -38.6 ps          +649.4 ps
large      461,667   62,479       -100.4 ps         +609.6 ps
========== ========= ============ ================= ====================

Before the calibration units were added, the same flow met timing on both
builds with +399 ps (small) and +287 ps (large) on ``clk``.

Failing paths
-------------

Every failing path starts at a window setting of the statistics engine
(``kind_q``, and ``pair_q`` on the large build) and ends in a lane's
multiplier or accumulator registers. Each of these flops drives every lane of
its group, about a thousand loads on the large build, and abc buffers the net
as a chain, which costs 0.9 ns before the lane logic starts. The lane logic
itself takes about 0.85 ns.

A registered copy of the setting in each lane was tried. Yosys merges the
identical copies back into one flop even when they are marked keep, so the
slack moved by 8 ps only and the change was not kept. The next attempt gives
each lane's copy its own load enable (taken only while that lane is idle),
which the merge cannot combine, and does the same for the pair-mode follower
select.

Other notes
-----------

The ``adc_clk`` domains have more than 600 ps of slack. The crossings into
``clk`` are declared asynchronous, so the reads of the elastic buffer storage
by the core domain are not timed here. The design allows two core cycles for
the data words and one for the registered head tag, and layout must constrain
those paths with maximum delays.
