Mutation testing
================

The mutants are deliberate test bugs. Each one is a single-line change to the
shipped RTL and is applied only to a copy of the sources in the build folder,
never to ``rtl/`` itself, so no switch or define in the product turns a mutant
on. A mutant is killed when the test named for it fails on the changed copy
while the same test passes on the unchanged design.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads the files of ``rtl/lpt.f`` except the packages
and collects the candidate lines. Blank lines, comments, declarations, module
port lists, instance connections, loop and generate headers, reset conditions,
constant functions, initial blocks and assertions are left out, and so is any
line to which no operator applies. A line is control when it is a condition
(``if`` or ``case``), belongs to a reset branch, assigns a valid, enable,
state, counter or similar control signal, or computes a comparison or logical
expression. Every other line is data.

The candidates are shuffled once with ``shuf`` fed by a fixed random source
(``shuf --random-source=<(yes lapis)``). The draw then walks the shuffled list
three times: it takes the first line of every unit, then further lines up to
three per unit, then any line, until it holds 15 control and 15 data lines. The
units are those of the unit sections of the specification, with the FIFO and
reset synchronizer grouped as ``common`` and ``lpt_top`` as ``top``.

The table is drawn once and was committed before any mutant was run. A row
leaves it only when its mutant does not build or its line no longer exists.
A later draw only appends rows (``draw.py --add-control N`` or
``--add-data N``), and the script refuses to overwrite an existing table.
Rows m32 to m43 were appended by ``draw.py --new-since 6340432
--add-control 6 --add-data 6``, which draws with the same seed from the lines
added or changed since that commit only (the basis filter update, the order
session, the response path, the risk gate's fills, host frames and the fixes
of the reviews). Because that draw placed no row in the transmitter or the risk gate,
rows m44 to m51 were appended by two more draws of the same kind restricted to
those units' files (``--files`` with a list of ``lpt_order_tx.sv`` and
``lpt_tx_*.sv``, then of ``lpt_risk_gate.sv``, ``lpt_risk_regs.sv``,
``lpt_risk_resp.sv`` and ``lpt_resp_queue.sv``, two control and two data lines
each). Those two draws read their lines from commit 112e994.
Rows m52 to m59 were appended by ``draw.py --new-since 112e994 --add-control 4
--add-data 4``, which read its lines from commit 49860b2, the merge of the new
filter engine (``lpt_kalman_engine.sv``, ``lpt_kalman_mul.sv`` and
``lpt_kalman_recip.sv``), the estimator's fresh flags and the host release by
client order ID. Its pool of 223 lines held no session, response or host frame
line, because none of those had changed since 112e994. Rows m60 to m65 were appended by ``draw.py --new-since c8b9879
--add-control 3 --add-data 3``, which read its lines from commit 10b0af8, the
trimming of overlapping session segments and the drop of a response segment
admitted behind a bad verdict. When the drop became a stop of the stream, the
text of row m60 (``trim_wait_q <= 1'b0;``) stood on two lines of its file, and
``--follow`` took the nearer one, so the row was edited to point back at the
reset branch, where it was drawn. Row m62 (``if (first) begin``) was edited
to point at the trim state's update in the same way, after a line of
the same text above it became the nearer one. Rows m66 to m68 were appended by
``draw.py --new-since 842ac23 --add-control 2 --add-data 1``, which read its
lines from commit 43a1a8d, the treatment of a segment that a pointer write
drops. Before any run they were given ``session_pointer_write``, because the
decoder's own testbench ties the drop input to zero. Rows m69 to m80 were appended by ``draw.py --files
dv/mutants/feed_lines_files.f --new-since 349cc0c --add-control 6 --add-data
6``, which draws with the same seed from the lines of the decoder, the
estimator, the futures book and the instrument lookup (the files of
``dv/mutants/feed_lines_files.f``) that were added or changed by feed lines A
and B since that commit. It read its lines from commit 4adfcd7, and its pool
held 371 lines (254 of the decoder, 64 of the estimator, 47 of the book and 6
of the lookup). The draw placed no row in the lookup. Row m80 did not build
and left the table, and row m81 was drawn in its place with the same options
and ``--add-data 1 --seed lapis2``, which read its lines from commit a3fce4f.
The generated seed table of the filter is left out of every draw. Rows m82 to m93
were appended by ``draw.py --new-since 2e07a1a --add-control 6 --add-data
6``, which draws with the same seed from every line of the shipped RTL that
the second order port with session failover added or changed since that
commit, and read its lines from the tree of its own commit. Its pool held 655
lines. The draw named the unit testbench of the failover unit
(``test-failover``) and of the response decoder (``test-resp-decoder``) for
their rows, and a top-level test for the others. Before any run, rows m89,
m91, m92 and m93 were given the top-level failover test that reaches their
line (``fo_queue_full``, ``fo_host_close``, ``review_fo4`` and
``fo_two_ports``), because the test of their unit at the draw runs with
session 1 unused. Row m90 (``rtl/lpt_risk_gate.sv``, ``held_q[2]`` to
``held_q[3]``) indexes past the three held releases and does not elaborate,
so it left the table, and row m94 was drawn in its place with the same options
and ``--add-data 1 --seed lapis2``, which read its lines from the tree of the
commit that adds it. Row m95 was drawn with the same options and
``--add-control 1 --seed lapis3``. When edits move a drawn line, ``draw.py --follow`` points its row at the
line that now holds the old text, and a row whose text is gone would leave the
table. With ``--since REV``, the row's line in the table of that revision is
carried through the diff of its file since the revision, so a text that
stands on several lines keeps its own line, and a row whose line was changed
leaves the table. ``draw.py --check`` changes nothing and fails when the old
text of a row is not on its line, so it shows whether a table still fits the
sources.

Rows m97 to m109 were not drawn. They stand on the lines that the order of
sequence numbers modulo 2^64 changed in ``lpt_seq_tracker``,
``lpt_est_lane`` and ``lpt_fut_book`` (commits 45a4763, 5ef1eba and
649ac82), one row per line, and each takes the line, operator and fault that
``draw.py --list`` gives for it. The statement that sets ``next_passes_q``
stands on two lines and a row changes one, so row m102 stands on its
continuation line. The draw leaves the packages out, but the runner changes a
line of any file, so row m109 stands on the return of ``seq_after`` in
``lpt_pkg.sv``, with the unit ``common``. The first operator of that line,
``off_by_one``, turns ``back[SeqW-1]`` into ``back[SeqW+1]``, which indexes
past the 64-bit difference and does not elaborate, so the row takes the next
operator that applies (``signal_zero``, ``return '0;``). None of the
operators taken gives a mutant equivalent by construction. The other lines
of the change, such as the differences themselves and the assertions, have
no row.

Operators
---------

Each drawn line gets the first operator of ``dv/mutants/operators.txt`` that
applies to it, and only the first match on the line is changed. The operators
act on the right-hand side of an assignment, on the condition of an ``if`` or
``case``, or on the continuation line of a longer statement.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - ``eq_ne``
     - ``==`` and ``!=`` swapped
   * - ``lt_le``
     - ``<`` and ``<=`` swapped, or ``>`` and ``>=``
   * - ``and_or``
     - ``&&`` and ``||`` swapped
   * - ``drop_not``
     - a logical ``!`` removed
   * - ``off_by_one``
     - ``+ 1`` turned into ``- 1`` or the reverse, outside part-selects
   * - ``ternary_swap``
     - the two arms of ``?:`` swapped
   * - ``invert_const``
     - a constant assigned whole is inverted (``'0`` and ``'1``, ``1'b0``
       and ``1'b1``), reset values included
   * - ``add_sub``
     - a binary ``+`` and ``-`` swapped, outside part-selects
   * - ``bitwise``
     - a binary ``^`` becomes ``|``, ``|`` becomes ``&``, ``&`` becomes ``|``
   * - ``bit_flip``
     - the lowest bit of a constant bit index flipped
   * - ``signal_zero``
     - the first signal operand, with its field and index, replaced by ``'0``

Choice of test
--------------

The test column gives the make target and the test name. A unit with a
testbench of its own (the feed decoder, the index estimator with the
instrument lookup and the RAM wrappers, and the order builder) uses that
testbench. Every other unit uses the top-level test that drives it most
directly.
The futures book has a testbench of its own too (``make test-fut-book``,
selected by seed), which the rows of its sequence compare name. The book's
earlier rows name a top-level test.

Table
-----

.. csv-table:: Mutant table
   :file: ../dv/mutants/mutants.csv
   :header-rows: 1

Changes to the table
--------------------

Mutant ``m17`` (``rtl/lpt_reset_sync.sv`` line 19, ``sync_q[Stages-1]`` to
``sync_q[Stages+1]``) indexes past the synchronizer and does not elaborate, so
it left the table. Its id is not reused, and its line is excluded from later
draws. One data row (``m31``) was drawn in its place with
``draw.py --add-data 1 --seed lapis2``.

Mutant ``m47`` (``rtl/lpt_tx_regs.sv`` line 461, ``host_buf_q[2*word+1]`` to
``host_buf_q[2*word-1]``) indexes below the host frame buffer for word 0 and
does not elaborate, so it left the table in the same way.

Rows ``m05`` to ``m07`` and ``m12`` to ``m14`` moved up by one line when a
line above them was removed from ``lpt_est_host`` and ``lpt_inst_lookup``, and
their line numbers were updated. Their old and new text did not change.

Mutant ``m39`` (``rtl/lpt_kalman_engine.sv``, the mantissa operand of the old
shared multiplier) left the table when the filter engine was rebuilt, because
its line is gone. Rows ``m18`` to ``m20`` moved with the risk gate's release
and position write changes, and ``draw.py --follow`` updated their line
numbers. Their old and new text did not change. Row ``m51`` moved down by six
lines when the response queue's depth and frame groups became fields of the
configuration struct, and ``draw.py --follow`` updated it in the same way.
Rows ``m41`` to ``m43`` and ``m65`` moved down by five lines when the order
session began to take a ``start`` of its followed frame ID as a verdict, and
``draw.py --follow`` gave the same new line numbers.

Mutant ``m80`` (``rtl/lpt_seq_tracker.sv`` line 396, ``next_line_q <=
sum_line_q`` to ``next_line_q <= '0``) assigns a bit constant to an enum and
does not elaborate, so it left the table in the same way.

The feed line feature moved the lines of rows ``m05`` to ``m07`` and ``m54``
in the estimator and of ``m34`` and ``m35`` in the decoder's registers.
``draw.py --follow --since 349cc0c`` and then ``--since ed4eea9`` carried
them to their new lines, and the lines of ``m10`` and ``m12`` to ``m14`` in
the book and the lookup were moved in the same way before. Their old and new
text did not change, and ``draw.py --check`` passes on the table.

The second order port moved the lines of rows ``m01``, ``m02``, ``m08``,
``m09``, ``m18`` to ``m20``, ``m26``, ``m30``, ``m33``, ``m41`` to ``m46``,
``m48`` to ``m51`` and ``m65``. ``draw.py --follow --since 2e07a1a`` carried
them to their new lines, their old and new text did not change, and
``draw.py --check`` passes on the table. The transmitter's further draw
(``dv/mutants/order_tx_extra``) was carried in the same way.

The order of sequence numbers modulo 2^64 moved the lines of rows ``m10`` and
``m75`` to ``m77`` in the book and ``m78``, ``m79`` and ``m81`` in the
tracker. Their line numbers were updated, their old and new text did not
change, and ``draw.py --check`` passes on the table of 104 rows.

The first run used the tests named at the draw. Eight rows survived their
named test and were then run against every test of the top-level testbench or
of their unit testbench. Each was killed by an existing test, which the table
now names.

.. list-table:: Tests named after the first run
   :header-rows: 1

   * - Mutant
     - Test at the draw (survived)
     - Test now (kills)
   * - ``m03``
     - ``tb-test orders_random``
     - ``tb-test reg_reset``
   * - ``m04``
     - ``tb-test orders_random``
     - ``tb-test trading_cooldown``
   * - ``m12``
     - ``test-index-est lookup``
     - ``test-index-est reset``
   * - ``m15``
     - ``tb-test orders_random``
     - ``tb-test review_sr1_observation``
   * - ``m18``
     - ``tb-test orders_directed``
     - ``tb-test trading_risk_limits``
   * - ``m20``
     - ``tb-test orders_directed``
     - ``tb-test reg_reset``
   * - ``m22``
     - ``tb-test pcs_lock``
     - ``tb-test lock_loss_mid_frame``
   * - ``m31``
     - ``tb-test reset_mid_traffic``
     - ``test-order-tx single_order``

Running
-------

``make mutants`` runs ``dv/mutants/run.py``. The runner first takes one
snapshot of the sources, so that edits made while it runs change nothing, and
runs every test of the table on the unchanged design in a copy of its own.
Then, for each row, it copies ``rtl/`` and ``dv/`` (with the make files,
``tools/``, ``syn/``, ``sw/`` and ``doc/`` that the targets need) into
``$(BUILD)/mutants/<id>/``, replaces the line and stops the row with an error
if the old text is not on that line. The changed design must elaborate with
slang, or the row is recorded as a build error. The test target then runs in
the copy, restricted to the named test, with the cycle watchdog of that test.

A target can hold several runs of one test (seeds, build sizes, a start from
random register values). The runs are compared one by one with the same runs
on the unchanged design, and a run that already fails there is not counted.

.. list-table:: Outcomes
   :header-rows: 1

   * - Outcome
     - Meaning
   * - killed
     - a run that passes on the unchanged design failed, and its log shows
       that a check of the testbench or an RTL assertion reported (a test
       verdict line, the watchdog message or the text of a check)
   * - survived
     - every counted run passed
   * - time-out
     - the wall-clock limit (``MUTANTS_TIMEOUT``, 900 s) stopped the target,
       which is never counted as a kill
   * - no verdict
     - the target failed without a report from any check, for example when
       the simulator could not compile the copy
   * - build error
     - the copy does not elaborate
   * - not applied
     - the old text is not on the recorded line
   * - not run
     - no run of the test passes on the unchanged design, so the test cannot
       judge the mutant

The results go to ``$(BUILD)/mutants/results.csv``. The target fails when any
row ends other than killed and is neither waived nor proved equivalent. At
most two rows may carry a waiver, each with its reason in the ``waiver``
column.

``run.py --only <ids> --test "<target> [test]"`` runs chosen rows against
another test, or against every test of a target, as a probe. Its results go
to ``probe.csv`` and do not count.

Equivalent mutants
------------------

``make mutants-equiv`` runs ``dv/mutants/equiv.py``, which proves the rows
listed in ``dv/mutants/equivalent.txt`` equivalent to the unchanged module
with eqy, once for every build given there. The proof reads the packages and
the one module, with its concurrent assertions left out, because the reader
takes none. The changed signal is left unmatched, so only the module outputs
and the registers matched by name must agree. The default parameter ``Cfg``
is replaced by ``BuildCfg`` on both sides so that the build defines reach the
module. Each partition is tried with the SAT-based induction of depth 5,
stopped after 60 s, and then with abc pdr. The induction settles most
partitions fastest, but had not settled the CRC of the encoder after
10 minutes, which structural hashing in pdr settles at once. A row that
names ``first=pdr`` in its line of the list tries pdr first.

Some mutants differ from the unchanged module only under an input sequence
that the enclosing unit never produces. Such a row names the unit in its line
of the list (``top=``), the file list to read (``list=``) and the signals to
leave unmatched (``nomatch=``), and the proof then reads the whole unit,
flattened, with the changed module in it. The unmatched signals are those
that carry the sequence, so that one partition holds both the cause and the
changed line.

Such a row can instead be proved on its own module inside a wrapper
(``wrapper=``), which turns the rule that the enclosing unit keeps on the
module's inputs into logic. An input sequence that breaks the rule is changed
into one that keeps it, and a sequence that keeps it passes unchanged, so the
module sees exactly the sequences that keep the rule and every other input
is free. The wrapper's register and the signals that carry the rule are left
unmatched. Because the proof then holds only for inputs that keep the rule,
the rule is also proved as a lemma (``lemma=``) on the unchanged unit that
drives those inputs (``driver=`` names its file list). The lemma is an
immediate assertion in a formal top that holds the driving unit with all of
its inputs free and a reset in the first cycle, and SymbiYosys proves it with
abc pdr. The reader of the lemma takes no concurrent assertion, so they are cut
from copies of the unit's files, and the script stops if anything other than
an assertion follows the first of them. The row is proved only when both the
equivalence and the lemma hold.

A row of a module alone can also leave further signals unmatched
(``nomatch=``) when the changed register is read only under a condition held
in other state of the module. The partitions then hold that state from both
sides, and no input is restricted.

A proof or lemma that fails, times out or cannot read its sources leaves the
row open. A time-out stops every solver of the proof. ``make mutants`` accepts
a survivor as equivalent only when the proof of every listed build is
recorded in ``$(BUILD)/mutants/equiv`` (``$(BUILD)/mutants_tx/equiv`` for the
further transmitter draw below). The record holds a digest of every file that
the proof reads (the packages, the module, and the wrapper, lemma and unit
files where a row names them), so an edit of any of them calls for a new
proof.

Results
-------

The results below were produced by ``make mutants`` (which runs ``make
mutants-equiv`` first) on the sources with rows m01 to m43, by the same
runner with ``--only`` for rows m44 to m51 on the sources that added them, and
by ``make mutants MUTANTS_ONLY=m52,...,m59 MUTANTS_JOBS=3`` for rows m52 to
m59 on commit a76bce8, which passes (seven killed, one proved equivalent).
That commit holds the same filter, estimator and risk gate sources as the
draw, because the two branches had not changed since. Rows m01 to
m51 were not run again on the merged sources. Of those 57 rows, which then
included m39, 52 were killed, three survived and were proved equivalent, and
two survived and were waived. Every test named in the table passed on the unchanged design when its
rows were run.

Rows m60 to m65 were run by ``dv/mutants/run.py --only
m60,m61,m62,m63,m64,m65 --jobs 2`` on the design of commit 1d1a418 merged
with the trimmed segment tests, before those tests were merged into the main
line. Every baseline run passed. Rows m62 to m65 are killed by failed checks
of their tests (position, pointer and counter mismatches, and the
assertions that the parser and session agree on a trimmed segment and that a
trimmed segment never ends before its first new byte). Rows m60 and m61
survive ``test-feed-decoder random``. Each sets a reset value of the trim
state (``trim_wait_q`` and ``trim_lane_q``), which the first payload beat of
every segment loads before any read. ``m60`` is proved equivalent by
``equiv.py --only m60 --jobs 2`` (about 6 minutes), last on the sources of
commit 5f62ed6.

``m61`` is also proved equivalent, at the ports of ``lpt_feed_resp`` and with
every input free. The lane ``trim_lane_q`` reaches the start lane ``lo`` only
through ``take_first`` on a beat that is not a first beat, and there only
while ``trim_wait_q`` is set. The flag resets to zero and is set only by a
first payload beat, which loads the lane in the same cycle. A later beat
before any first beat since reset therefore finds the flag clear and starts
at lane 0 on both sides, so no rule of the driving unit is needed and the
row has no wrapper or lemma. The first proof left only the lane unmatched
and failed at ``take_lane``, which does differ after reset, because it
selects the lane on every beat that is not a first beat and is read only
through ``lo``. The second also left ``take_lane`` unmatched and failed at
``lo``, whose partition took ``trim_wait_q``, matched by name, as a free
input and so could not see that the flag stays clear until a first beat. The
row now also leaves ``trim_wait_q``, ``trim_left_q``, ``take_first`` and
``lo`` unmatched, so the partitions of ``take`` and of the
start lane in ``token_d`` hold the flag, its count and both lanes. SAT-based
induction left those four partitions undecided and abc pdr proved them.
``equiv.py --only m61 --jobs 2`` proved all 1,343 partitions in 3 min 56 s on
the sources of commit d3b1550, and ``run.py --only m61 --jobs 1`` then ran the
baseline and the mutant (four runs each, all passed) and accepted the row as
survived and proved equivalent, with exit code 0. ``make mutants
MUTANTS_ONLY=m61 MUTANTS_JOBS=2`` on commit 3959af3 passed in 7 min 18 s, of
which the proof took 6 min 57 s on a heavily loaded machine. The full ``make
mutants`` was not run again after this row was proved.

Two checks were run on copies of the sources to show that this proof can
fail. These are deliberate test bugs. Each changes ``lpt_feed_resp`` on both
sides of the proof so that the lane can be read while it still holds its
reset value, and each copy was run with the same row (``equiv.py --only m61 --jobs 1``,
about 9 minutes each).

.. list-table:: Checks of the m61 proof
   :header-rows: 1

   * - Copy
     - Result
   * - ``trim_wait_q`` resets to one, so a later beat right after reset
       reads the lane
     - fails (exit 2), abc pdr finds the three partitions of the start lane in
       ``token_d`` not equivalent, and the other 1,340 are proved
   * - a first payload beat keeps ``trim_lane_q`` instead of loading it
     - fails in the same way (exit 2, the same three partitions not
       equivalent)

Rows m69 to m81 were run by ``make mutants MUTANTS_ONLY=m69,...,m80
MUTANTS_JOBS=1`` and then by ``dv/mutants/run.py --only`` for the rows whose
test changed, on the sources of commits 55a683e to fa01cf7, which hold the
same RTL. Every baseline run passed except that of ``tb-test reg_reset``.
Before any run, each row was given a test of the feature in place of the
script's choice, because the script names ``orders_random`` for the book,
which sends no fill record, and the decoder tests of its map
(``faults``, ``host``, ``seq``) set no fill window. The names were
``test-index-est fills`` and ``reset`` for the estimator rows,
``tb-test ab_futures`` for the book rows ``m75`` and ``m76``, ``reg_reset``
for ``m77``, and decoder tests of the fill feature (``fill``,
``fill_random``, ``random``, ``reset`` and ``lines``) for the decoder rows.

* ``tb-test reg_reset`` failed on those commits, because the decoder's
  ``BLOCKED`` register read 0x0000FFFF right after reset on every port while
  the test expected the table's reset value of 0. Every channel is faulted
  while the link is down, and the test already made that exception for
  ``FAULT`` only. So ``m77`` (the book's ``FILLS_APPLIED`` counter reset to
  all ones) was not run against it, and ``ab_futures``, which reads that
  counter, kills it.
* ``m71`` and ``m72`` zero the channel in the event data of a range fault of
  cause 6 (a bad verdict, held or at capture) and survived
  ``fill_random``. ``m74`` makes ``FILL_SELECT`` always select channel 0 and
  survived ``random``. A probe of all 19 decoder tests (``run.py --test
  test-feed-decoder``) had the three killed by ``fill``, which their rows now
  name.
* ``m80`` assigns ``'0`` to an enum and does not build, see above.
* ``m79`` changes the reset value of ``sum_low_q``, the low number at the
  packet end, which ``end_q`` loads at the edge that sets ``sum_valid_q``, so
  it is read only after it was loaded. It survived ``test-feed-decoder
  reset`` and is proved equivalent on ``lpt_seq_tracker`` alone. The first
  proof left only ``sum_low_q`` unmatched and failed at ``next_low_q``,
  whose partition took ``sum_valid_q`` as a free input. With ``sum_valid_q``
  also unmatched (``nomatch=sum_valid_q``), ``equiv.py --only m79 --jobs 2``
  proved all 1,523 partitions by SAT-based induction in 2 min 42 s on commit
  03b9c57.

Rows m78, m79 and m81 were last run on commit 03b9c57, with the outcomes of
the table below.

Rows m66 to m68 were run in the same way with ``--only m66,m67,m68`` on the
design of commit ea24df7 merged with the pointer write test. The baseline
passed, and ``m66`` and ``m67`` are killed by ``session_pointer_write``
(responses of the dropped segment applied). ``m68`` marks every segment's
capture as dropped, which only a message split across segments shows, so it
survived ``session_pointer_write``. Run by the runner's probe option
(``--test "tb-test session_split"``) it is killed by ``session_split``, which
its row now names.

Rows m82 to m95 were run with ``run.py --only`` on the design of their draw
(m83 to m88 and m94 on their unit testbench, the others on the top-level
testbench with the C model), and m18 to m20, m48 to m51 and m91 again after
the risk gate's last change. The baseline of each test passed.

The template words, staging registers, deferred command and template table of
both decoders later moved into one module, ``lpt_tmpl_regs``, and the
deferred command has a reset there, as the feed decoder's always had. Rows
m34, m35, m86, m88 and m94 now stand on its lines, and m73 and m74 on the
moved lines of ``lpt_feed_regs``. Because the statements were rewritten, the
old texts of m34, m35, m86 and m94 no longer exist, and each of these rows
was given the statement of the new module that does the same work with the
same operator (m86, formerly the refusal of a command while one is pending,
is now the acceptance of a command, as the refusal is m35's line). The seven
rows were run with ``run.py --only`` on the new design, and each was killed
by the test of its row, with passing baselines.

Row m87 stands on the reset of the deferred command in ``lpt_tmpl_regs``
(``cmd_q <= '0;`` to ``cmd_q <= '1;``), the fault it had on the response
decoder's own command register. A row names one test and the module serves
both decoders, so row m96 puts the same fault under the feed decoder's test
(``test-feed-decoder host``, the draw script's test for the module). Row m96
was not drawn. It takes the line, operator and fault that ``draw.py --list``
gives for that line.

Both rows survive their tests (9 and 4 runs), and m96 also survives every
test of the feed decoder's testbench (``run.py --only m96 --test
test-feed-decoder``, 76 runs). The command is read only while its pending
flag is set, and the write that sets the flag loads it, so its reset value
reaches neither the template table nor the sequence tracker. The proofs of
both rows read the whole decoder that holds the module (``top=lpt_resp_decoder``,
and ``top=lpt_feed_decoder`` of port 0 with the file list
``dv/mutants/feed_decoder.f``), because the rule that the command is read only
while pending holds from reset only. The command, its pending flag, the apply
strobes and the nets that carry the command are left unmatched, so every
partition that reads the command also holds the flag. In the feed decoder
these include the event sources of the fault unit (``u_faults.source_valid``
and ``source_data``), whose load entry carries the command's channel. Each
partition of the template table then holds the table's whole write network,
which SAT-based induction proved in 47 s with 4.8 GB of memory for one
partition and abc pdr in 9 s with 240 MB, so both rows name ``first=pdr``.

These proofs are far longer than the others, so they stand in
``dv/mutants/equivalent_long.txt`` and run outside CI (``make
mutants-equiv-long``, into the folder that ``make mutants`` reads, so that a
later ``make mutants`` counts their rows as proved). In CI both rows are
listed in ``dv/mutants/known.txt``: ``run.py`` reports a listed survivor as
known and does not fail on it, and still fails on a listed row that does not
build or apply.

.. list-table:: Proofs of m87 and m96
   :header-rows: 1

   * - Mutant
     - Unit read
     - Partitions
     - Time
     - Outcome
   * - ``m87``
     - ``lpt_resp_decoder``
     - 4,601
     - 28 min 52 s
     - proved, at commit ``d39f603``
   * - ``m96``
     - ``lpt_feed_decoder``, port 0
     - 19,650
     - 62 min 24 s
     - proved, at commit ``4f24bff``

Each proof ran alone at two jobs beside other jobs (``equiv.py --only <id>
--jobs 2``, which ``make mutants-equiv-long MUTANTS_ONLY=<id>
MUTANTS_JOBS=2`` runs). With both records in place, ``make mutants
MUTANTS_ONLY=m78,m79,m81,m87,m96 MUTANTS_JOBS=2`` on commit 4f24bff killed
m78 and m81, proved m79 again and accepted m87 and m96 as survived and proved
equivalent, with exit code 0 in 157 s. The proof of m96 covers port 0. Port 1
differs from it only in constants, and port 2 adds the order response stream,
which reads the table but not the command. Neither of the two was proved.

Rows m97 to m109 were run by ``make mutants
MUTANTS_ONLY=m97,m98,...,m109 MUTANTS_JOBS=2`` on commit ``8727f66``, with
the tests then named for m102 and m105 to m108. None of them is listed in
``dv/mutants/equivalent.txt``, so the proof step did nothing, and the target
took 81 s. Every baseline run passed. Eleven rows were killed and two
survived (m102 and m107). m105 to m108 then named ``test-fut-book 1``, and
``make mutants MUTANTS_ONLY=m105,m106,m107,m108`` killed all four.

Each row names the cheapest test that kills it, judged by the time of its
make target. The killing tests were found with the probe option, against
every test of the feed decoder's testbench for rows m97 to m102 and m109 (84
runs), against every test of the estimator's for m103 and m104 (62 runs), and
against chosen top-level tests and the book's testbench for the book's rows.
Of the decoder tests that were timed, ``lines``, ``deadline`` and ``seq``
took the least time, and about the same. ``fill_half`` is the cheapest
estimator test that kills m103 and m104. ``fill_wrap`` and
``fill_wrap_forward`` do not, because each of their cases ends the same when
only bit 63 of the number ahead or of the row is read. No top-level test
kills m107, which changes the outcome only when the fill's number equals
the side's or lies 2^63 from it, and the book's testbench sends both.

``m102`` reads bit 63 of the range's high number in place of
``seq_after(sum_low_q, sum_high_q)``. That arm is taken only for a fill
packet whose end does not lie after the range's low number, which needs a
fill packet cut short by a malformed message at or before the low number.
Such a packet's malformed finding closes its range with cause 7 on the pins
by cycle *e* + 2, before its capture in *e* + 4, and the fault unit reads the
close flag only for an open range, so the change cannot reach an output. The row
survives every test of the feed decoder's testbench, ``wrap_order`` among
them, which sends that packet on ranges whose high number has bit 63 set,
and the top-level tests ``seq_wrap_range``, ``seq_wrap_fill``,
``seq_wrap_gap``, ``seq_wrap_copy``, ``seq_wrap_in_order``,
``seq_wrap_fill_newer``, ``ab_bad_fill``, ``ab_malformed_opener`` and
``ab_random``. Its proof over the whole feed decoder of port 0 is a row of
``dv/mutants/equivalent_long.txt`` (``make mutants-equiv-long``), and CI
reports the row as a known survivor (``dv/mutants/known.txt``). The one run
of that proof, ``make mutants-equiv-long MUTANTS_ONLY=m102`` on commit
``014ee24`` beside a CI run, was stopped after 74 minutes with 4,845
partitions proved and none failed, so the row is not proved.

.. csv-table:: Results of the mutant run
   :header: Mutant, Unit, Class, Test, Outcome

   ``m01``, csr, data, ``tb-test reg_access``, killed
   ``m02``, csr, data, ``tb-test reg_access``, killed
   ``m03``, decision, control, ``tb-test reg_reset``, killed
   ``m04``, decision, data, ``tb-test trading_cooldown``, killed
   ``m05``, index_est, control, ``test-index-est random``, survived (proved equivalent)
   ``m06``, index_est, control, ``test-index-est random``, killed
   ``m07``, index_est, control, ``test-index-est random``, killed
   ``m08``, event_log, control, ``tb-test event_queue_full``, killed
   ``m09``, event_log, data, ``tb-test event_queue_full``, killed
   ``m10``, fut_book, control, ``tb-test orders_random``, survived (proved equivalent)
   ``m11``, hdr_parser, data, ``tb-test parser_layouts``, killed
   ``m12``, inst_lookup, control, ``test-index-est reset``, killed
   ``m13``, inst_lookup, data, ``test-index-est lookup``, killed
   ``m14``, inst_lookup, control, ``test-index-est lookup``, killed
   ``m15``, kalman, control, ``tb-test review_sr1_observation``, killed
   ``m16``, memories, data, ``test-index-est random``, killed
   ``m18``, risk_gate, data, ``tb-test trading_risk_limits``, killed
   ``m19``, risk_gate, data, ``tb-test orders_directed``, killed
   ``m20``, risk_gate, data, ``tb-test reg_reset``, killed
   ``m21``, rx_mac, control, ``tb-test crc_lengths``, killed
   ``m22``, rx_pcs, control, ``tb-test lock_loss_mid_frame``, killed
   ``m23``, time, control, ``tb-test time``, killed
   ``m24``, time, control, ``tb-test time``, killed
   ``m25``, feed_decoder, control, ``test-feed-decoder templates``, killed
   ``m26``, top, control, ``tb-test orders_random``, killed
   ``m27``, order_tx, data, ``test-order-tx checksum_layouts``, killed
   ``m28``, order_tx, data, ``test-order-tx random_traffic``, killed
   ``m29``, tx_idle, data, ``tb-test pcs_lock``, killed
   ``m30``, order_tx, data, ``test-order-tx reg_access``, killed
   ``m31``, common, data, ``test-order-tx single_order``, killed
   ``m32``, decision, data, ``tb-test orders_random``, killed
   ``m33``, event_log, control, ``tb-test orders_directed``, killed
   ``m34``, feed_decoder, data, ``test-feed-decoder host``, killed
   ``m35``, feed_decoder, control, ``test-feed-decoder host``, killed
   ``m36``, hdr_parser, data, ``tb-test session_bad_frames``, killed
   ``m37``, hdr_parser, data, ``tb-test session_bad_frames``, killed
   ``m38``, kalman, control, ``tb-test kalman_random``, killed
   ``m39``, kalman, data, ``tb-test kalman_random``, killed (row left the table later, its line is gone)
   ``m40``, rx_mac, data, ``tb-test review_rr2_id_reuse``, killed
   ``m41``, session, control, ``tb-test session_registers``, survived (waived)
   ``m42``, session, control, ``tb-test session_registers``, killed
   ``m43``, session, control, ``tb-test session_registers``, killed
   ``m44``, order_tx, data, ``test-order-tx host_patch_layouts``, killed
   ``m45``, order_tx, control, ``test-order-tx host_patch_layouts``, killed
   ``m46``, order_tx, control, ``test-order-tx host_patch_layouts``, killed
   ``m48``, risk_gate, control, ``tb-test session_bad_frames``, survived (waived)
   ``m49``, risk_gate, control, ``tb-test review_dr6_response_queue``, killed
   ``m50``, risk_gate, data, ``tb-test session_bad_frames``, killed
   ``m51``, risk_gate, data, ``tb-test session_done_cancel_reject``, killed
   ``m52``, index_est, control, ``test-index-est fresh_reset``, killed
   ``m53``, index_est, control, ``test-index-est random``, killed
   ``m54``, index_est, control, ``test-index-est random``, killed
   ``m55``, kalman, data, ``tb-test kalman_random``, killed
   ``m56``, kalman, data, ``tb-test kalman_random``, killed
   ``m57``, kalman, data, ``tb-test kalman_random``, killed
   ``m58``, kalman, control, ``tb-test kalman_random``, survived (proved equivalent)
   ``m59``, kalman, data, ``test-kalman``, killed
   ``m60``, feed_decoder, control, ``test-feed-decoder random``, survived (proved equivalent)
   ``m61``, feed_decoder, control, ``test-feed-decoder random``, survived (proved equivalent)
   ``m62``, feed_decoder, control, ``tb-test session_trim_lanes``, killed
   ``m63``, hdr_parser, data, ``tb-test session_trim_one_byte``, killed
   ``m64``, hdr_parser, data, ``tb-test session_trim_one_byte``, killed
   ``m65``, session, data, ``tb-test session_random``, killed
   ``m66``, feed_decoder, control, ``tb-test session_pointer_write``, killed
   ``m67``, feed_decoder, data, ``tb-test session_pointer_write``, killed
   ``m68``, feed_decoder, control, ``tb-test session_split``, killed (survived ``session_pointer_write``)
   ``m69``, index_est, control, ``test-index-est fills``, killed
   ``m70``, index_est, control, ``test-index-est reset``, killed
   ``m71``, feed_decoder, data, ``test-feed-decoder fill``, killed (survived ``fill_random``)
   ``m72``, feed_decoder, data, ``test-feed-decoder fill``, killed (survived ``fill_random``)
   ``m73``, feed_decoder, data, ``test-feed-decoder fill``, killed
   ``m74``, feed_decoder, control, ``test-feed-decoder fill``, killed (survived ``random``)
   ``m75``, fut_book, data, ``tb-test ab_futures``, killed
   ``m76``, fut_book, control, ``tb-test ab_futures``, killed
   ``m77``, fut_book, control, ``tb-test ab_futures``, killed (``reg_reset`` fails on the unchanged design)
   ``m78``, feed_decoder, data, ``test-feed-decoder fill``, killed
   ``m79``, feed_decoder, control, ``test-feed-decoder reset``, survived (proved equivalent)
   ``m80``, feed_decoder, data, ``test-feed-decoder lines``, build error (row left the table)
   ``m81``, feed_decoder, data, ``test-feed-decoder fill``, killed
   ``m82``, csr, data, ``tb-test reg_access``, killed
   ``m83``, failover, control, ``test-failover``, killed
   ``m84``, failover, data, ``test-failover``, killed
   ``m85``, failover, control, ``test-failover``, killed
   ``m86``, resp_decoder, control, ``test-resp-decoder``, killed
   ``m87``, resp_decoder, control, ``test-resp-decoder``, survived (proved equivalent outside CI)
   ``m88``, resp_decoder, control, ``test-resp-decoder``, killed
   ``m89``, risk_gate, data, ``tb-test fo_queue_full``, killed
   ``m90``, risk_gate, data, ``tb-test orders_directed``, build error (row left the table)
   ``m91``, risk_gate, data, ``tb-test fo_host_close``, killed
   ``m92``, top, control, ``tb-test review_fo4``, killed
   ``m93``, top, data, ``tb-test fo_two_ports``, killed
   ``m94``, resp_decoder, data, ``test-resp-decoder``, killed
   ``m95``, rx_pcs, control, ``tb-test pcs_lock``, killed
   ``m96``, feed_decoder, control, ``test-feed-decoder host``, survived (proved equivalent outside CI)
   ``m97``, feed_decoder, control, ``test-feed-decoder lines``, killed
   ``m98``, feed_decoder, control, ``test-feed-decoder deadline``, killed
   ``m99``, feed_decoder, control, ``test-feed-decoder lines``, killed
   ``m100``, feed_decoder, control, ``test-feed-decoder deadline``, killed (survived ``seq``)
   ``m101``, feed_decoder, data, ``test-feed-decoder deadline``, killed
   ``m102``, feed_decoder, data, ``test-feed-decoder wrap_order``, survived (proof outside CI)
   ``m103``, index_est, control, ``test-index-est fill_half``, killed
   ``m104``, index_est, control, ``test-index-est fill_half``, killed
   ``m105``, fut_book, control, ``test-fut-book 1``, killed
   ``m106``, fut_book, control, ``test-fut-book 1``, killed
   ``m107``, fut_book, control, ``test-fut-book 1``, killed
   ``m108``, fut_book, control, ``test-fut-book 1``, killed
   ``m109``, common, data, ``test-feed-decoder lines``, killed

Eight mutants survive their test and are proved equivalent: ``m05``,
``m10`` and ``m58`` below, and ``m60``, ``m61``, ``m79``, ``m87`` and ``m96``
above (``m87`` and ``m96`` outside CI).

* ``m05`` leaves ``op_q.valid`` set when a lane accepts the operation. The bit
  is read only while ``state_q`` is ``StOffer``, every entry into ``StOffer``
  loads ``op_next`` with the bit set, and the accepting cycle always leaves
  ``StOffer``, so the stale bit is never seen. The proof covers the default
  build only.
* ``m10`` starts the contract match vector at all ones. The loop that
  follows overwrites every built contract, and the priority encoder reads
  only the built contracts, so the extra bits are never used. The proof
  covers builds of 1, 2 and 8 contracts.
* ``m58`` is described below. Its proof covers the default build and took
  1 minute.

The proof of ``m05`` was repeated after the strategy order changed and still
holds (5 minutes). That of ``m10`` was repeated with the current script at
all three builds on commit 6e4cd3c (``equiv.py --only m10 --jobs 3 --timeout
900``) and holds.

.. list-table:: Repeated proof of m10
   :header-rows: 1

   * - Build
     - Partitions proved
     - Time
   * - ``LPT_NUM_CONTRACTS=1``
     - 2,483
     - 3 min 7 s
   * - ``LPT_NUM_CONTRACTS=2``
     - 2,357
     - 4 min 40 s
   * - ``LPT_NUM_CONTRACTS=8``
     - 1,613
     - 3 min 28 s

The three builds took 11 min 17 s in all, while other jobs shared the
machine's eight cores.

Two mutants are waived, the most the table allows, each with the reason in
its ``waiver`` column.

* ``m41`` turns the session's register write condition from ``ack_q &&
  valid && write`` into ``ack_q || valid && write``. Reads reach the unit with
  zero byte strobes, so on a read the changed write does nothing. On a write
  it also lands in the request cycle, one cycle before the acknowledge, which
  shows only when a segment is classified in exactly that cycle. No test
  aligns a register write with a segment to the cycle, and the change is not
  equivalent, so it is waived rather than proved.
* ``m48`` resolves a new response group on a verdict of another frame in its
  capture cycle instead of its own. A response is captured at most five
  cycles after its frame's Terminate word reaches the MAC, and that frame's
  verdict is broadcast six cycles after it, so no verdict of its own frame
  falls in the capture cycle. Every other frame of the port ended before this
  one started and had its verdict out earlier, so no other verdict falls there
  while the frame is pending. The branch is out of reach at the top level but
  not in the unit alone, so an equivalence proof of the unit would fail, and
  the row is waived.

Rows m36, m37, m40 and m41 to m43 name a test other than the one the draw
script chose by unit, because the script's choice (``parser_layouts``,
``crc_lengths`` or ``session_random``) does not exercise the changed line:
the TCP checksum rows name ``session_bad_frames``, the frame ID row names
``review_rr2_id_reuse``, and the session register rows name
``session_registers``, which was written for them after they first survived.
Row m33 names ``orders_directed``, whose order reports use the changed record
end, after it survived ``event_queue_full``. Before any run, row m62 was given
``session_trim_lanes`` and rows m63 and m64 ``session_trim_one_byte`` in place
of the script's choice, because the decoder's own testbench sends no trimmed
segment and ``parser_layouts`` no session segment.

Three of the rows m52 to m59 survived the test chosen at the draw.

* ``m52`` resets the estimator's fresh flags to one instead of zero, so the
  first reload of a constituent row after reset is skipped. It survived
  ``test-index-est random``, whose set-up writes every price row before its
  first reload. The new test ``fresh_reset`` loads a constituent without a
  price write and reloads it, and the reference keeps the reload, so the price
  read back and the skip counter differ from the mutant's.
* ``m59`` zeroes the left-shifted product of the filter engine, which is used
  only for a negative shift, given by the two gain steps for a large
  normalization shift. It survived ``kalman_random`` and is killed by the
  filter's unit testbench (``test-kalman``, three seeds), which the table now
  names.
* ``m58`` takes the left shift also for a shift of zero, where both branches
  give the product unchanged. It survived ``kalman_random`` and
  ``test-kalman`` and is proved equivalent. The engine holds the multiplier
  and the reciprocal, so its proof reads them too and keeps them as black
  boxes, which they can be because the change does not reach them.

Further transmitter mutants
---------------------------

A blind draw of 60 further one-line faults in the order transmitter, outside
the table, was once made and left seven alive, but those faults were not
recorded. A fresh set of 60 was therefore drawn the same way, with the fixed
seed, from the transmitter's own files (``dv/mutants/order_tx_extra/files.f``)
and without the lines that already have a row in the table::

   draw.py --files dv/mutants/order_tx_extra/files.f --count 60 \
     --exclude dv/mutants/mutants.csv --prefix x \
     --table dv/mutants/order_tx_extra/mutants.csv

The draw read its lines from commit 276edee, and the set was committed before
it was run. Its 30 control and 30 data rows keep their own ids (``x01`` to
``x60``) and their test column names the whole order transmitter testbench
(``test-order-tx``, all 35 tests in five runs), which judged each row::

   python3 dv/mutants/run.py --table dv/mutants/order_tx_extra/mutants.csv \
     --build $(BUILD)/mutants_tx

Of the 60 rows, 56 are killed, one does not build (``x19``, a constant
assigned to an enum field) and three survive. Row ``x19`` has since left the
set, as a row that does not build leaves the main table, so the set holds 59
rows. Each survivor is judged below.

.. list-table:: Survivors of the further transmitter draw
   :header-rows: 1

   * - Mutant
     - Change
     - Outcome
   * - ``x32``
     - ``lpt_tx_frame.sv`` line 255, ``pad_max_q <= '0`` to ``'1`` at the start
       of a host frame
     - proved equivalent within the transmitter
   * - ``x37``
     - ``lpt_tx_pcs.sv`` line 67, ``fcs_lane_i - 3'd4`` to ``+ 3'd4``
     - proved equivalent (``lpt_tx_pcs`` alone)
   * - ``x38``
     - ``lpt_tx_pcs.sv`` line 117, ``beat_valid_i && beat_fcs_i`` to ``||``
     - proved equivalent within the transmitter

``x37`` changes a 3-bit sum, in which adding 4 and subtracting 4 give the
same value. ``x32`` lets a host frame pad up to 255 beats while its verdict is
missing, but a host frame never waits for a verdict: ``flight_resolved`` is
set while ``cur_host_q`` is, and both follow the same start, so the pad limit
of a host frame is never read. ``x38`` also loads the FCS tail on data beats,
but the tail is read only by a terminate block without the FCS, which always
follows the beat that carries the FCS and loaded it there.

Neither can be killed from the transmitter's ports, because the lemmas below
show that the transmitter never gives its frame builder or its encoder the
inputs under which the change shows. Each is therefore proved on its module
alone inside a wrapper, and the wrapper's rule is proved as a lemma on the
unit that drives the module. Every other input of the module is free, and
every input of the driving unit is free in its lemma. An earlier proof of
``x32`` that read the whole transmitter, flattened, was stopped by its
15-minute limit with about 170 of some thousands of partitions settled.

.. list-table:: Proofs of x32 and x38
   :header-rows: 1

   * - Mutant
     - Module read
     - Free inputs
     - Wrapper rule
     - Lemma, on the unit
   * - ``x32``
     - ``lpt_tx_frame`` in ``lpt_tx_frame_env``
     - all but ``resolved_i``
     - ``resolved_i`` is held high from a start with ``start_host_i`` to the
       next start
     - ``a_host_resolved``, on ``lpt_order_tx``: the frame builder's
       ``resolved_i`` is high from a host start to the next start
   * - ``x38``
     - ``lpt_tx_pcs`` in ``lpt_tx_pcs_env``
     - all but ``beat_term_i``
     - a valid terminate beat without the FCS is dropped unless the beat of
       the cycle before was valid and carried the FCS
     - ``a_term_after_fcs``, on ``lpt_tx_frame``: a valid terminate beat
       without the FCS comes only in the cycle after a valid beat with it

The wrappers and lemmas are in ``dv/mutants/wrappers``. The eqy proofs use the
strategies of the table's proofs (SAT-based induction, then abc pdr).

``make mutants-tx-extra`` runs the set. It first proves the rows of
``dv/mutants/order_tx_extra/equivalent.txt`` (``make mutants-tx-extra-equiv``)
and then runs every row against the whole unit testbench with the runner of
the table, under ``$(BUILD)/mutants_tx``. It fails when a row is neither
killed nor proved equivalent at every listed build.

``make mutants-tx-extra MUTANTS_JOBS=2`` on commit 86787a2 passed in 11 min
8 s, with 56 rows killed and the three survivors proved equivalent at the
default build. The baseline of the testbench took 9 s, and so did each
survivor, while every killed row failed within its first run. The same
target on commit 38901b2, after the wrappers had moved to their own folder,
passed again in 8 min 22 s, with the proof of ``x32`` in 4 min 50 s. The
times vary with the other jobs on the machine.

.. list-table:: Proofs of the further draw in the make run
   :header-rows: 1

   * - Mutant
     - Partitions
     - Equivalence
     - Lemma
   * - ``x32``
     - 4,390
     - 6 min 30 s
     - 5 s
   * - ``x37``
     - 198
     - 1 min 31 s
     - none
   * - ``x38``
     - 336
     - 1 min 25 s
     - under 1 s

``make mutants-tx-extra-equiv MUTANTS_JOBS=4``, with the four jobs that CI
gives the mutation runs, proved the three rows in 6 min 16 s (``x32`` in
3 min 50 s, ``x37`` in 1 min 7 s and ``x38`` in 1 min 10 s). The whole target
was not timed at four jobs. With the 70 s that the runs of the rows took at
two jobs, it should take about 7 to 8 minutes. It runs in ``make ci`` as a
step of its own (``mutants-tx``), side by side with ``make mutants``.

Three checks were run on copies, outside any target, to show that these proofs can fail.
With the rule taken out of the wrapper (the input passed straight through),
the proof of ``x38`` fails at the partition of the encoder's payload and that
of ``x32`` at the partition of ``fcs_now``, where pdr finds a difference in
both. With its assertion inverted, the lemma of ``x38`` fails at step 4, so a
terminate beat without the FCS is reached, and so does the lemma of ``x32``
with ``a_host_resolved`` replaced by the assertion that no host frame starts.
