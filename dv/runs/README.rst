.. ---------------------------------------------------------------------------
.. README.rst : test run descriptions
.. ---------------------------------------------------------------------------

=========
Test runs
=========

1. Runs
=======

A test run is one simulation of one HDL top with one cocotb test module. Each
run is described by one YAML file in this folder, named after the run.
``dv/run_tests.py`` builds every selected run in its own folder
``build/runs/<name>/``, starts the simulator through the hook that
``tools/tools.mk`` exports, and reads the cocotb results file.

``make test`` runs every run that is not tagged ``long``, and
``make test-long`` runs those that are, except the gate-level run. A narrower
selection is passed in ``SELECT``, for example
``make test SELECT="--group unit"``, ``make test SELECT="--tag fifo"`` or
``make test SELECT="common_fifo_depth1"``. ``python3 dv/run_tests.py --list``
prints the runs. Runs start in the order of their ``timeout``, longest first,
so that the last runs to end are short ones.

2. Keys
=======

The keys of a run file are listed in the table below. Paths are relative to
the repository root.

=============== ======== ========================================================
Key             Needed   Meaning
=============== ======== ========================================================
``name``        yes      Run name, equal to the file name without ``.yaml``
``toplevel``    yes      HDL top module
``sources``     \*       Source files, read after the file lists
``filelists``   \*       ``.f`` file lists (``+incdir+``, ``+define+``, ``-f``)
``incdirs``     no       Include folders
``defines``     no       Macros, as a mapping (``NAME: value``, or ``null``)
``parameters``  no       Parameters of the top, as a mapping
``test_module`` yes      Python test module, or a list of modules
``python_path`` yes      Folders added to ``PYTHONPATH``
``seed``        yes      Positive integer, for the simulator and for Python
``group``       yes      ``unit`` or ``top``
``tags``        no       List of words for selection (``long`` leaves ``make test``)
``known_issue`` no       Reason text of a run that fails by a known miss
                         (section 4)
``known_miss``  no       Regular expression that the failure line of the known
                         miss matches in full. Given with ``known_issue``
``timeout``     no       Wall-clock limit in seconds (default 900)
``plusargs``    no       List of plusargs for the simulation
``env``         no       Environment variables for the test module
``random_init`` no       ``true`` starts the registers of the top from random
                         values drawn from ``seed``
``tests``       no       Expected test count, where it cannot be read from the
                         module
=============== ======== ========================================================

\* At least one of ``sources`` and ``filelists`` is given.

An example of a unit run follows.

.. code-block:: yaml

   name: common_fifo_depth1
   toplevel: tmg_fifo
   filelists: [rtl/common/common.f, rtl/common/common_chk.f]
   sources: [dv/macros/fakeram_256x128.v, dv/macros/fakeram7_64x256.v, dv/macros/fakeregfile_128x64.v]
   parameters: {WIDTH: 8, DEPTH: 1}
   env: {FIFO_WIDTH: 8, FIFO_DEPTH: 1, FIFO_FORM: g_registers}
   test_module: test_fifo
   python_path: [dv/unit/common]
   seed: 21
   group: unit
   random_init: true
   tags: [common, fifo]

3. Results
==========

A run passes only if the simulation ends, the results file is there, every
test in it passed, and it reports exactly as many tests as the module holds.
The expected count is read from the module: each function decorated with
``cocotb.test`` counts once, times the number of value combinations of its
``cocotb.parametrize`` decorator. A test missing from the results counts as
failed. The first failed assertion or ``$error`` ends the simulation, so the
test running at that moment fails and the tests after it are missing.

The table below gives the outcome of a run.

============== ===============================================================
Status         Cause
============== ===============================================================
``passed``     Every test passed
``failed``     At least one test failed (an assertion, a check, a watchdog)
``count``      Fewer or more tests reported than the module holds
``crash``      The simulator exited with an error although every test passed
``no-results`` No results file (a build error or a crash)
``build``      The shared coverage model did not build (coverage only)
``timeout``    The wall-clock limit was reached
``error``      The run file or a file list could not be read
============== ===============================================================

The runner prints one line per run and closes with ``N passed, N failed``,
the tests summed over all runs. It exits with a non-zero status if any run did
not pass.

4. Known issues
===============

A run with a ``known_issue`` reason is run like any other. It counts as a
known issue only when the simulation exits normally, the results file reports
every test of the module with none skipped, and every test that did not pass
failed with the known miss. The failure line of a test is the exception type
and message that cocotb writes into the results file (for example
``AssertionError: load short of its regime: no UCI request was passed by two
BP builds``), and it must match ``known_miss`` in full. Such a run is printed
with its reason and counted on a separate line, and it does not fail ``make
test``.

Any other failure fails the run and ``make test``, as it does for a run
without the key. Examples are a check other than the known miss, a
cycle-watchdog expiry, a test ended in error, the wall-clock limit, a
simulator crash and a missing or short results file. The known miss is
raised after every other check of its test, so that it hides none of them.
A run that keeps failing stays in the suite with its reason. When it passes
again, the runner says so and both keys are removed.

5. Long runs
============

A run is tagged ``long`` when it takes too long for CI, or when it only
repeats the checks of a run that ``make test`` keeps, at greater length or on
another seed. The table below lists these runs.

=================================== ============================== =============================================
Run                                 Checks kept in make test       Reason
=================================== ============================== =============================================
``scl_latency``                     ``scl``                        Same test (``test_latency``) and seed as
                                                                   ``scl``. ``make scl-latency`` runs it by name
``top_random_long``                 ``top_random_s1``              400 random jobs in place of 40
``top_random_abort_long``           ``top_random_abort``           200 random jobs in place of 40
``top_occasion_target_s2``          ``top_occasion_target``        Second seed of the occasion target
``top_occasion_target_s3``          ``top_occasion_target``        Third seed of the occasion target
``top_occasion_target_list_s2``     ``top_occasion_target_list``   Second seed of the occasion target with
                                                                   ``BP_LIST`` 3
``top_occasion_target_list_s3``     ``top_occasion_target_list``   Third seed of the occasion target with
                                                                   ``BP_LIST`` 3
``top_latency_ca``                  ``top_latency_ca_short``       24 contended trials in place of 4.
                                                                   ``make scl-latency`` runs it by name
``top_occasion_ca_s2``              ``top_occasion_ca``            Second seed of the carrier-aggregation target
``top_occasion_ca_s3``              ``top_occasion_ca``            Third seed of the carrier-aggregation target
``top_occasion_ca_list_s2``         ``top_occasion_ca_list``       Second seed of the carrier-aggregation target
                                                                   with ``BP_LIST`` 3 on the first cell
``top_occasion_ca_list_s3``         ``top_occasion_ca_list``       Third seed of the carrier-aggregation target
                                                                   with ``BP_LIST`` 3 on the first cell
``top_occasion_target_quant_s2``    ``top_occasion_target_quant``  Second seed of the occasion target with
                                                                   ``QUANT`` 1 on every candidate
``top_occasion_target_quant_s3``    ``top_occasion_target_quant``  Third seed of the occasion target with
                                                                   ``QUANT`` 1 on every candidate
``top_occasion_ca_quant_s2``        ``top_occasion_ca_quant``      Second seed of the carrier-aggregation target
                                                                   with ``QUANT`` 1 on every candidate
``top_occasion_ca_quant_s3``        ``top_occasion_ca_quant``      Third seed of the carrier-aggregation target
                                                                   with ``QUANT`` 1 on every candidate
``top_occasion_ca_side``            none                           Two loads reported without a target, run by
                                                                   ``make occasion-ca``
``top_seq_wrap``                    none                           More than 65,536 records take about an hour
``top_ring_stop_long``              ``top_ring_stop``              Every gap of the abort and scan cases, 96
                                                                   disable rounds and 12 write-error rounds
``top_gate``                        none                           Synthesized netlist, run by ``make gate``
=================================== ============================== =============================================

6. Shared coverage models
=========================

On the coverage hook (``--coverage``), runs with the same top, flat file
list (defines included) and parameters share one model, which is built once
in ``build/coverage/models/`` and started by each run. Seeds, test modules,
plusargs, the random start state and the environment are read when the
model starts, so they may differ between the runs of one model. A model
build has its own wall-clock limit (``--build-timeout``, 3,600 s), and each
run keeps its ``timeout`` for the simulation alone. When a model does not
build, every run of it ends with the status ``build``.
