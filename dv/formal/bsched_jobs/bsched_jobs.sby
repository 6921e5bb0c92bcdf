# ---------------------------------------------------------------------------
# bsched_jobs.sby : scheduler jobs, results and watchdog
# ---------------------------------------------------------------------------
[tasks]
prove
prove_slots3
cover

[options]
prove: mode prove
prove: depth 16
prove_slots3: mode prove
prove_slots3: depth 16
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
prove_slots3: smtbmc yices
cover: btor btormc

[script]
# The scheduler takes its slot count from the shared definitions, so the job
# builds its own copy of them with two slots, or three for prove_slots3
! mkdir -p small && sed -e '/^localparam integer SLOTS /s/= 8;/= 2;/' -e '/^localparam integer SLOT_W /s/= 3;/= 1;/' shipped/tmg_defs.vh > small/tmg_defs.vh
! mkdir -p small3 && sed -e '/^localparam integer SLOTS /s/= 8;/= 3;/' -e '/^localparam integer SLOT_W /s/= 3;/= 2;/' shipped/tmg_defs.vh > small3/tmg_defs.vh
prove: read_slang -I small --top bsched_jobs tmg_bsched_queue.v tmg_bsched_engine.v tmg_bsched.v bsched_jobs.sv
prove_slots3: read_slang -I small3 -D PROOF_SLOTS3 --top bsched_jobs tmg_bsched_queue.v tmg_bsched_engine.v tmg_bsched.v bsched_jobs.sv
cover: read_slang -I small -D COVER_ENV --top bsched_jobs tmg_bsched_queue.v tmg_bsched_engine.v tmg_bsched.v bsched_jobs.sv
prep -top bsched_jobs
# The job store arrays become registers, which the solver handles faster
memory_map
opt -fast

[files]
shipped/tmg_defs.vh ../../../rtl/include/tmg_defs.vh
../../../rtl/bsched/tmg_bsched_queue.v
../../../rtl/bsched/tmg_bsched_engine.v
../../../rtl/bsched/tmg_bsched.v
bsched_jobs.sv
