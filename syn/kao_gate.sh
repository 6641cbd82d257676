#!/usr/bin/env bash
# Gate-level runs of the reduced-lane netlists

set -u

for name in GATE_DIR GATE_RESULTS GATE_STAGES GATE_TEST GATE_CASE GATE_SEED GATE_CYCLES \
  GATE_RUN_CYCLES GATE_DEBUG GATE_CORR GATE_PARTS GATE_BUILD_MEM GATE_SEQ_DELAY GATE_TIME IVERILOG VVP VERILATOR \
  YOSYS PYTHON PNR_LANES PNR_BLOCKS SIM_LIST FLOW_HOME OPENROAD; do
  [ -n "${!name+set}" ] || { echo "gate: $name is not set, run the script through make gate"; exit 1; }
done

# Find the cell libraries and models
stdcell="$FLOW_HOME/platforms/asap7/verilog/stdcell"
shopt -s nullglob
cell_libs=("$stdcell"/*RVT*.v)
seq_cells=("$stdcell"/*SEQ_RVT*.v)
macros=(dv/unit/asap7/fake*.sv)
models=(dv/unit/asap7/cells/*_ASAP7_75t_R.sv)
cores=(dv/unit/asap7/cells/kao_cell_cores.sv)
shopt -u nullglob
seq_library="${seq_cells[0]:-}"
seq_name=$(basename "${seq_library:-none}")
seq_delayed="$GATE_DIR/cells/$seq_name"

testbench=(rtl/kao_pkg.sv dv/model/kao_model_pkg.sv dv/tb/kao_tb_if.sv dv/tb/kao_tb_pkg.sv
  dv/tb/kao_tb_source.sv dv/tb/kao_tb_mem.sv dv/tb/kao_tb_sink.sv dv/tb/kao_tb_top.sv)
verilator_flags=(--main --exe --assert --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique
  --x-initial unique -Irtl -Idv/tb -Idv/tests --top-module kao_tb_top
  "+define+KAO_LANES=$PNR_LANES" "+define+KAO_BLOCKS=$PNR_BLOCKS" +define+KAO_GATE)
icarus_flags=(-g2012 -Isyn "-DKAO_BLOCKS=$PNR_BLOCKS")
compile_flags=(-f "$PWD/dv/tb/kao_tb_build.mk" -j 2 OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)

# Time one part into $dir/<part>.time
timed() {
  local part=$1
  shift
  "$GATE_TIME" -f "%e s, peak %M kB" -o "$dir/$part.time" "$@"
}

took() {
  tail -1 "$dir/$1.time"
}

has_part() {
  case " $GATE_PARTS " in *" $1 "*) return 0 ;; esac
  return 1
}

# Give the sequential cells a clock-to-output delay of GATE_SEQ_DELAY ns
# Without it Icarus lets a flop further down the clock tree than the flop that
# feeds it take the new data in the same time step. The library is renamed into
# place, so a run beside it never reads it half written.
delay_seq_cells() {
  [ ${#seq_cells[@]} -eq 1 ] || return 1
  mkdir -p "$(dirname "$seq_delayed")"
  sed -E "s/^(\s*)buf \((QN?), /\1buf #$GATE_SEQ_DELAY (\2, /" "$seq_library" > "$seq_delayed.$$" &&
    [ "$(grep -c "buf #$GATE_SEQ_DELAY (Q" "$seq_delayed.$$")" -gt 20 ] &&
    mv -f "$seq_delayed.$$" "$seq_delayed"
}

# List the design with the sequential library replaced by the given files
with_seq_cells() {
  local file
  for file in "${design[@]}"; do
    if [ "$file" = "$seq_library" ]; then printf '%s\n' "$@"; else printf '%s\n' "$file"; fi
  done
}

# Write the netlist after global routing from its layout database
# The netlist goes into the gate folder and not into the results of the flow.
# It is written under a name of its own and renamed into place, so that a run
# of the same stage with other parts can go side by side. A failed write stops
# the stage, so an old copy is never run.
write_netlist() {
  local odb="$GATE_RESULTS/5_1_grt.odb" fresh="$netlist.$$"
  rm -f "$fresh"
  if [ ! -f "$odb" ]; then
    echo "gate: $stage: FAIL, nothing run, not found: $odb"
    return 1
  fi
  echo "== gate: $stage: netlist of $odb in OpenROAD"
  if timed netlist env KAO_GATE_ODB="$odb" KAO_GATE_VERILOG="$fresh" "$OPENROAD" -no_init -no_splash \
    -exit syn/kao_gate_netlist.tcl > "$dir/netlist.log" 2>&1 &&
    grep -q "^netlist: wrote" "$dir/netlist.log" && ! grep -qE "^\[ERROR|^netlist: FAIL" "$dir/netlist.log" &&
    [ -s "$fresh" ] && mv -f "$fresh" "$netlist"; then
    sed -n "s/^netlist: /gate: $stage: /p" "$dir/netlist.log"
    echo "gate: $stage: netlist written ($(took netlist))"
  else
    rm -f "$fresh"
    grep -m 20 -E "^\[ERROR|^netlist: FAIL" "$dir/netlist.log" || tail -20 "$dir/netlist.log"
    echo "gate: $stage: FAIL, nothing run, netlist not written from $odb"
    return 1
  fi
}

# Check that a design file defines every cell of the netlist
known_cells() {
  local defined used unknown
  defined=$(grep -hoE '^\s*module\s+[A-Za-z_][A-Za-z0-9_$]*' "${design[@]}" | awk '{print $2}' | sort -u)
  used=$(grep -hoE '^\s+[A-Za-z_][A-Za-z0-9_$]*\s+\S+\s*\(' "$netlist" | awk '{print $1}' |
    grep -vxE 'module|input|output|inout|wire|reg|assign|always|initial' | sort -u)
  if [ -z "$used" ]; then
    echo "gate: $stage: FAIL, nothing run, no cell instance found in $netlist"
    return 1
  fi
  unknown=$(comm -13 <(printf '%s\n' "$defined") <(printf '%s\n' "$used"))
  if [ -n "$unknown" ]; then
    echo "gate: $stage: FAIL, nothing run, no model for the cells:" $unknown
    return 1
  fi
  echo "gate: $stage: $(printf '%s\n' "$used" | wc -l) cell types in $(basename "$netlist"), each with a model"
}

# Run the top-level test in Verilator
# Verilator compiles the tables of the library flops into blocking updates, so
# every sequential cell of a netlist is replaced with its model first. The
# Verilator step runs under GATE_BUILD_MEM megabytes of address space, and the
# C++ compile runs without a limit because the compiler reserves far more
# address space than it uses.
part_test() {
  local built=0 verilator_design=("${design[@]}") target=$netlist
  [ "$stage" = rtl ] && target="the RTL of $SIM_LIST"
  echo "== gate: $stage: building the testbench on $target"
  if [ "$stage" != rtl ]; then
    mkdir -p "$dir/cells"
    if ! "$PYTHON" syn/kao_gate_cells.py --library "$seq_library" --netlist "$netlist" \
      --out "$seq_modelled" "${cores[@]/#/--support=}" "${models[@]}" > "$dir/cells.log" 2>&1; then
      sed "s/^cells: /gate: $stage: /" "$dir/cells.log"
      echo "gate: $stage: FAIL testbench build, sequential cells not replaced"
      status=1
      verilator_design=()
    else
      sed -n "s/^cells: /gate: $stage: /p" "$dir/cells.log"
      mapfile -t verilator_design < <(with_seq_cells "$seq_modelled" "${cores[@]}" "${models[@]}")
    fi
  fi

  # Build the testbench
  if [ ${#verilator_design[@]} -eq 0 ]; then
    :
  elif ! (ulimit -v $((GATE_BUILD_MEM * 1024)) && timed verilate "$VERILATOR" "${verilator_flags[@]}" \
    --Mdir "$dir/obj" "${testbench[@]}" "${verilator_design[@]}") > "$dir/build.log" 2>&1; then
    grep -m 20 "%Error" "$dir/build.log" || tail -20 "$dir/build.log"
    if grep -qiE "bad_alloc|out of memory|cannot allocate" "$dir/build.log"; then
      echo "gate: $stage: Verilator stopped at the limit of $GATE_BUILD_MEM MB (GATE_BUILD_MEM)"
    fi
    echo "gate: $stage: FAIL testbench build in Verilator ($(took verilate))"
    status=1
  else
    echo "gate: $stage: Verilator done ($(took verilate)), compiling the model"
    if timed compile env -u MAKEFLAGS -u MFLAGS make -C "$dir/obj" -f Vkao_tb_top.mk \
      "${compile_flags[@]}" >> "$dir/build.log" 2>&1; then
      built=1
      echo "gate: $stage: testbench built ($(took compile))"
    else
      grep -m 20 -iE "error" "$dir/build.log" || tail -20 "$dir/build.log"
      echo "gate: $stage: FAIL testbench build in C++ ($(took compile))"
      status=1
    fi
  fi

  # Run the test on the gate case
  ln -sfn "$PWD/dv/tests/cases/$GATE_CASE" "$dir/extra/$GATE_TEST"
  echo "== gate: $stage: test $GATE_TEST on case $GATE_CASE, seed $GATE_SEED"
  if [ $built = 0 ]; then
    echo "gate: $stage: FAIL $GATE_TEST on $GATE_CASE, no testbench to run"
  elif timed test "$dir/obj/Vkao_tb_top" "+test=$GATE_TEST" "+seed=$GATE_SEED" \
    "+max_cycles=$GATE_CYCLES" "+extra_cases=$dir/extra" "+verilator+seed+$GATE_SEED" \
    +verilator+rand+reset+2 > "$dir/run.log" 2>&1 &&
    grep -q "^PASS $GATE_TEST" "$dir/run.log" && ! grep -qE "^FAIL|%Error|%Fatal" "$dir/run.log"; then
    echo "gate: $stage: PASS $GATE_TEST on $GATE_CASE ($(took test))"
  else
    tail -20 "$dir/run.log"
    echo "gate: $stage: FAIL $GATE_TEST on $GATE_CASE"
    status=1
  fi
}

# Check the reset from X in Icarus
part_reset() {
  echo "== gate: $stage: reset from X in Icarus Verilog"
  if ! timed reset_build "$IVERILOG" "${icarus_flags[@]}" -o "$dir/reset.vvp" -s kao_gate_reset_tb \
    syn/kao_gate_reset_tb.sv "${icarus_design[@]}" > "$dir/reset_build.log" 2>&1; then
    tail -20 "$dir/reset_build.log"
    echo "gate: $stage: FAIL reset from X, Icarus build failed"
    status=1
  elif { timed reset "$VVP" -n "$dir/reset.vvp" > "$dir/reset.log" 2>&1 || true; } &&
    grep -q "^PASS kao_gate_reset_tb" "$dir/reset.log"; then
    grep "^reset:" "$dir/reset.log" | sed "s/^/gate: $stage: /"
    echo "gate: $stage: PASS reset from X (build $(took reset_build), run $(took reset))"
  else
    tail -20 "$dir/reset.log"
    echo "gate: $stage: FAIL reset from X (build $(took reset_build), run $(took reset))"
    status=1
  fi
}

# Play the run case from X in Icarus
# Every kind of run has files of its own, so that runs of one stage with other
# settings can go side by side.
part_run() {
  local name="icarus_$run_tag"
  echo "== gate: $stage: $run_name of $run_case from X in Icarus Verilog"
  if ! timed "${name}_build" "$IVERILOG" "${icarus_flags[@]}" -o "$dir/$name.vvp" -s kao_gate_run_tb \
    syn/kao_gate_run_tb.sv "${icarus_design[@]}" > "$dir/${name}_build.log" 2>&1; then
    tail -20 "$dir/${name}_build.log"
    echo "gate: $stage: FAIL $run_name, Icarus build failed"
    status=1
    return
  fi
  echo "gate: $stage: Icarus build ($(took "${name}_build"))"

  # Stream the run log while it goes
  { timed "$name" "$VVP" -n "$dir/$name.vvp" "+run=$run_folder" "+cycles=$GATE_RUN_CYCLES" \
    "+debug=$GATE_DEBUG" 2>&1 ||
    echo "vvp exited with status $?"; } |
    tee "$dir/$name.log" | sed -u -n "s/^run: /gate: $stage: /p"
  if grep -q "^PASS kao_gate_run_tb" "$dir/$name.log"; then
    echo "gate: $stage: PASS $run_name from X ($(took "$name"))"
  else
    grep -E "^ERROR|^FAIL|^vvp exited" "$dir/$name.log" | head -20
    echo "gate: $stage: FAIL $run_name from X ($(took "$name"))"
    status=1
  fi
}

# Write the case of the correlated run with the counts of the model
# The case is written beside its folder and replaces it only when it differs,
# so a run of another stage never reads a half-written case.
make_corr_case() {
  local fresh="$run_dir.$$"
  echo "== gate: $run_case, case $GATE_CASE with correlated mode set and Y-correlated noise"
  rm -rf "$fresh"
  "$PYTHON" syn/kao_gate_corr.py --case "$GATE_CASE" --cap "$GATE_CORR" --out "$fresh" 2>&1 |
    sed -u "s/^corr: /gate: /"
  if [ "${PIPESTATUS[0]}" != 0 ]; then
    rm -rf "$fresh"
    echo "gate: FAIL, case with correlated mode not written"
    return 1
  fi
  if diff -rq "$fresh" "$run_dir" > /dev/null 2>&1; then
    rm -rf "$fresh"
  else
    rm -rf "$run_dir" && mv "$fresh" "$run_dir" || return 1
  fi
}

# Print the stream folder of a block in a case
# A case for several blocks holds block<b>/ for each, and a case for one block
# is itself the stream of block 0.
block_folder() {
  local case_dir=$1 block=$2
  if [ -d "$case_dir/block$block" ]; then
    echo "$case_dir/block$block"
  elif [ "$block" = 0 ] && [ ! -d "$case_dir/block1" ]; then
    echo "$case_dir"
  else
    return 1
  fi
}

# Image words of a hex file without its comments
image_words() {
  grep -v '^//' "$1"
}

# Write the folder of the Icarus run, with the stream, frames and counts of every block
# The frames come from the bit-exact model. The folder is written beside its
# place and replaces it only when it differs, so a run of another stage never
# reads it half written.
make_run_folder() {
  local fresh="$run_folder.$$" block source log
  rm -rf "$fresh"
  mkdir -p "$fresh"
  cp "$run_dir/image.hex" "$fresh/image.hex"
  for ((block = 0; block < PNR_BLOCKS; block++)); do
    if ! source=$(block_folder "$run_dir" "$block"); then
      echo "gate: FAIL, $run_case has no stream for block $block"
      rm -rf "$fresh"
      return 1
    fi
    if ! cmp -s <(image_words "$source/image.hex") <(image_words "$run_dir/image.hex"); then
      echo "gate: FAIL, the image of $source differs from that of $run_dir"
      rm -rf "$fresh"
      return 1
    fi

    # Decode the block's stream with the model
    echo "== gate: block $block, frames of $source from the bit-exact model"
    mkdir -p "$fresh/block$block"
    cp "$source/rounds.txt" "$fresh/block$block/rounds.txt"
    log="$fresh/block$block/model.log"
    if ! "$PYTHON" dv/py/kao_decode.py "$source" --out "$fresh/block$block/frames.txt" \
      --debug "$GATE_DEBUG" --esc 0 > "$log" 2>&1; then
      tail -20 "$log"
      echo "gate: FAIL, reference model failed on block $block"
      rm -rf "$fresh"
      return 1
    fi
    grep -E "^basis [01]: " "$log" | sed "s/^/gate: block $block: /"

    # Take the correlated-mode counts, which are 0 with the mode clear
    if [ -f "$source/counts.txt" ]; then
      cp "$source/counts.txt" "$fresh/block$block/counts.txt"
    else
      printf 'corr_legs 0\ncorr_wins 0\n' > "$fresh/block$block/counts.txt"
    fi
  done
  if diff -rq "$fresh" "$run_folder" > /dev/null 2>&1; then
    rm -rf "$fresh"
  else
    rm -rf "$run_folder" && mv "$fresh" "$run_folder"
  fi
}

# Write the RTL as plain Verilog for Icarus
# Icarus cannot read the RTL, so Yosys elaborates it and writes it with
# processes only, with no mapping to cells. Assertions are left out, as in
# synthesis.
elaborate_rtl() {
  local flags=() line fresh="$elaborated.$$"
  while read -r line; do
    case $line in
      +incdir+*) flags+=("-I${line#+incdir+}") ;;
      +define+*) flags+=("-D${line#+define+}") ;;
    esac
  done < "$SIM_LIST"
  flags+=(-DSYNTHESIS "-DKAO_LANES=$PNR_LANES" "-DKAO_BLOCKS=$PNR_BLOCKS")
  echo "== gate: $stage: RTL elaborated for Icarus in Yosys"
  mkdir -p "$dir"
  {
    echo "read_slang ${flags[*]} --top kao_top" $(grep -E '^rtl/.*\.sv$' "$SIM_LIST")
    printf '%s\n' "hierarchy -top kao_top" proc bmuxmap bwmuxmap demuxmap opt_clean \
      "write_verilog -noattr $fresh"
  } > "$dir/elaborate.ys"
  if (ulimit -v $((GATE_BUILD_MEM * 1024)) &&
    timed elaborate "$YOSYS" -q -l "$dir/elaborate.log" -s "$dir/elaborate.ys") > "$dir/elaborate.out" 2>&1 &&
    [ -s "$fresh" ]; then
    mv -f "$fresh" "$elaborated"
    echo "gate: $stage: RTL elaborated ($(took elaborate))"
  else
    rm -f "$fresh"
    tail -20 "$dir/elaborate.out"
    echo "gate: $stage: FAIL, RTL not elaborated for Icarus"
    return 1
  fi
}

# Run every part of GATE_PARTS on every stage, also after a failure
gate() {
  local part stage dir netlist file missing
  local -a design icarus_design
  [ -f "dv/tests/cases/$GATE_CASE/image.hex" ] ||
    { echo "gate: no case $GATE_CASE for $PNR_LANES lanes in dv/tests/cases"; exit 1; }
  [[ $PNR_BLOCKS =~ ^[1-4]$ ]] || { echo "gate: PNR_BLOCKS must be 1 to 4"; exit 1; }
  [ -x "$GATE_TIME" ] || { echo "gate: $GATE_TIME not found"; exit 1; }
  [ -n "${GATE_PARTS// /}" ] || { echo "gate: GATE_PARTS is empty"; exit 1; }
  case $GATE_DEBUG in
    0) run_name="operating run" mode_tag=run ;;
    1) run_name="debug-mode run" mode_tag=debug ;;
    *) echo "gate: GATE_DEBUG must be 0 or 1"; exit 1 ;;
  esac
  [[ $GATE_CORR =~ ^[0-9]+$ ]] && [ "$GATE_CORR" -le 63 ] ||
    { echo "gate: GATE_CORR must be 0 (mode clear) or a phase-2 cap of 1 to 63"; exit 1; }
  for part in $GATE_PARTS; do
    case $part in
      test | reset | run) ;;
      *) echo "gate: unknown part $part in GATE_PARTS"; exit 1 ;;
    esac
  done

  # Choose the case of the Icarus run
  mkdir -p "$GATE_DIR"
  run_case=$GATE_CASE
  run_dir="dv/tests/cases/$GATE_CASE"
  run_tag=$mode_tag
  if [ "$GATE_CORR" != 0 ]; then
    run_name="correlated $run_name"
    run_tag="corr${GATE_CORR}_$mode_tag"
    run_case="${GATE_CASE}_corr$GATE_CORR"
    run_dir="$GATE_DIR/cases/$run_case"
    if has_part run; then
      make_corr_case || exit 1
    fi
  fi

  # Keep the stages of each build apart
  build_dir="$GATE_DIR/$(basename "$(dirname "$GATE_RESULTS")")"
  echo "== gate: $PNR_LANES lanes, $PNR_BLOCKS blocks, case $GATE_CASE, stages in $build_dir"

  # Give every block its stream and expected frames
  run_folder="$build_dir/runs/${run_case}_$mode_tag"
  if has_part run; then
    mkdir -p "$build_dir/runs"
    make_run_folder || exit 1
  fi

  status=0
  for stage in $GATE_STAGES; do
    dir="$build_dir/$stage"
    seq_delayed="$dir/cells/$seq_name"
    seq_modelled="$dir/cells/verilator_$seq_name"
    mkdir -p "$dir/extra"

    # Collect the design files of the stage
    case $stage in
      rtl) mapfile -t design < <(grep -E '^rtl/.*\.sv$' "$SIM_LIST" | grep -vx rtl/kao_pkg.sv) ;;
      synth) design=("$GATE_RESULTS/1_2_yosys.v" "${cell_libs[@]}" "$stdcell/empty.v" "${macros[@]}") ;;
      route) design=("$GATE_RESULTS/6_final.v" "${cell_libs[@]}" "$stdcell/empty.v" "${macros[@]}") ;;
      grt) design=("$dir/5_1_grt.v" "${cell_libs[@]}" "$stdcell/empty.v" "${macros[@]}") ;;
      *) echo "gate: FAIL unknown stage $stage"; status=1; continue ;;
    esac
    netlist=${design[0]}
    if [ "$stage" = grt ] && ! write_netlist; then
      status=1
      continue
    fi
    missing=""
    for file in "${design[@]}"; do
      [ -f "$file" ] || missing="$missing $file"
    done
    if [ "$stage" != rtl ] && [ ${#cell_libs[@]} -eq 0 ]; then
      missing="$missing ASAP7 cell models under FLOW_HOME"
    fi
    if [ -n "$missing" ]; then
      echo "gate: $stage: FAIL, nothing run, not found:$missing"
      status=1
      continue
    fi
    if [ "$stage" != rtl ] && ! known_cells; then
      status=1
      continue
    fi

    if has_part test; then
      part_test
    else
      echo "gate: $stage: $GATE_TEST not run, test is not in GATE_PARTS"
    fi

    # Run Icarus on the elaborated RTL, or on the library with delayed sequential cells
    if [ "$stage" = rtl ]; then
      has_part reset || has_part run || continue
      elaborated="$dir/kao_top_rtl.v"
      if ! elaborate_rtl; then
        status=1
        continue
      fi
      icarus_design=("$elaborated")
    elif ! delay_seq_cells; then
      echo "gate: $stage: FAIL, sequential cells with a delay not made from ${seq_cells[*]}"
      status=1
      continue
    else
      mapfile -t icarus_design < <(with_seq_cells "$seq_delayed")
    fi
    if has_part reset; then
      part_reset
    else
      echo "gate: $stage: reset from X not run, reset is not in GATE_PARTS"
    fi
    if has_part run; then
      part_run
    else
      echo "gate: $stage: $run_name not run, run is not in GATE_PARTS"
    fi
  done
  exit $status
}

# Check the Verilator cell models against the library cells
# The library cells in Icarus, with the clock-to-output delay of the gate runs,
# give the reference trace. The models run the same stimulus in Icarus and in
# Verilator, and every output bit that the reference knows must match.
cells() {
  local check="$GATE_DIR/cells/check" testbench=dv/unit/asap7/cells/kao_cell_check_tb.sv
  [ ${#models[@]} -gt 0 ] || { echo "gate-cells: no models in dv/unit/asap7/cells"; exit 1; }
  mkdir -p "$check"
  delay_seq_cells || { echo "gate-cells: FAIL, no library cells under FLOW_HOME"; exit 1; }

  echo "== gate-cells: models against the library cells"
  "$PYTHON" syn/kao_gate_cells.py --library "$seq_library" --testbench "$testbench" \
    "${cores[@]/#/--support=}" "${models[@]}" 2>&1 |
    sed "s/^cells: /gate-cells: /"
  [ "${PIPESTATUS[0]}" = 0 ] || exit 1

  echo "== gate-cells: reference trace from the library cells in Icarus"
  "$IVERILOG" -g2012 -o "$check/library.vvp" -s kao_cell_check_tb "$testbench" "$seq_delayed" \
    > "$check/library_build.log" 2>&1 || { tail -20 "$check/library_build.log"; exit 1; }
  "$VVP" -n "$check/library.vvp" > "$check/library.log" || exit 1

  echo "== gate-cells: models in Icarus"
  "$IVERILOG" -g2012 -o "$check/icarus.vvp" -s kao_cell_check_tb "$testbench" "${cores[@]}" "${models[@]}" \
    > "$check/icarus_build.log" 2>&1 || { tail -20 "$check/icarus_build.log"; exit 1; }
  "$VVP" -n "$check/icarus.vvp" > "$check/icarus.log" || exit 1

  echo "== gate-cells: models in Verilator"
  "$VERILATOR" --main --exe --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
    --x-initial unique --top-module kao_cell_check_tb --build -j 2 --Mdir "$check/obj" \
    "$testbench" "${cores[@]}" "${models[@]}" > "$check/verilator_build.log" 2>&1 ||
    { tail -20 "$check/verilator_build.log"; exit 1; }
  "$check/obj/Vkao_cell_check_tb" "+verilator+seed+$GATE_SEED" +verilator+rand+reset+2 \
    > "$check/verilator.log" || exit 1

  "$PYTHON" dv/py/kao_cell_check.py "$check/library.log" "$check/icarus.log" "$check/verilator.log"
}

case "${1:-}" in
  gate) gate ;;
  cells) cells ;;
  *) echo "usage: $0 gate|cells"; exit 1 ;;
esac
