#!/bin/bash
# Encodes every source picture with the model under a set of jobs and
# checks that ffmpeg's decoded picture equals the model's reconstruction.
set -u

if [ "${1:-}" = --one ]; then
    model=$2 work=$3 name=$4 picture=$5 format=$6 width=$7 height=$8
    shift 8
    pixel=nv12
    [ "$format" = p010 ] && pixel=p010le
    base="$work/$name"
    if ! "$model" -i "$picture" -o "$base.hevc" --recon "$base.recon.yuv" \
        --records "$base.records.txt" --work "$base.work.txt" --segments "$base.segments.txt" \
        --format "$format" --width "$width" --height "$height" "$@" >"$base.frames.txt" 2>"$base.log"; then
        echo "FAIL $name (model)"
        exit 0
    fi
    if ! ffmpeg -loglevel error -y -i "$base.hevc" -f rawvideo -pix_fmt $pixel \
        "$base.decoded.yuv" 2>>"$base.log"; then
        echo "FAIL $name (decoder)"
        exit 0
    fi
    if [ -s "$base.log" ]; then
        echo "FAIL $name (decoder messages)"
        exit 0
    fi
    if ! cmp -s "$base.decoded.yuv" "$base.recon.yuv"; then
        echo "FAIL $name (decoded picture differs from the reconstruction)"
        exit 0
    fi
    # Only a segment of one CTU may pass the byte limit, and it must be flagged
    limit=$(echo "$@" | sed -n 's/.*--slice-bytes \([0-9]*\).*/\1/p')
    if [ -n "$limit" ] && ! awk -v limit="$limit" '$1 == "segment" && \
        (($8 > limit) != ($10 == "oversize") || ($8 > limit && $6 != 1)) { bad = 1 }
        END { exit bad }' "$base.segments.txt"; then
        echo "FAIL $name (segment over the byte limit)"
        exit 0
    fi
    rm -f "$base.decoded.yuv" "$base.recon.yuv"

    # Allowance bounds, which the model keeps whether or not the allowances act
    if ! awk '$1 == "ctu" {
            for (i = 1; i < NF; i++) {
                if ($i == "bits") bits = $(i + 1)
                if ($i == "bound") bound = $(i + 1)
            }
            if (bits + 0 > bound + 0) over++
        }
        END { exit over > 0 }' "$base.work.txt"; then
        echo "FAIL $name (a CTU codes more bits than its allowance bound)"
        exit 0
    fi
    cap=0 allowance=0
    while [ $# -gt 1 ]; do
        [ "$1" = --cap-bits ] && cap=$2
        [ "$1" = --bit-allowance ] && allowance=$2
        shift
    done
    if [ "$allowance" = 1 ] && [ "$cap" != 0 ] &&
        ! awk -v cap="$cap" '{ if (8 * $3 > cap) over++ } END { exit over > 0 }' "$base.frames.txt"; then
        echo "FAIL $name (a frame passes its cap)"
        exit 0
    fi
    echo "PASS $name"
    exit 0
fi

model=${1:-build/model/jr_model}
cases=${2:-build/cases}
work=${3:-build/model/test}
jobs=${JOBS:-$(nproc)}

if ! command -v ffmpeg >/dev/null; then
    echo "test-model: ffmpeg not found"
    echo "0 passed, 1 failed"
    exit 1
fi
pictures=$(ls "$cases"/*.yuv 2>/dev/null)
if [ ! -x "$model" ] || [ -z "$pictures" ]; then
    echo "test-model: model or source pictures missing"
    echo "0 passed, 1 failed"
    exit 1
fi
rm -rf "$work"
mkdir -p "$work"

# Jobs: name and options
configs=(
    "full-q32|--qp 32"
    "rough-q27-spread|--rough-only 1 --qp 27 --qg-depth 1 --qp-spread 4"
    "full-q0-sdh|--qp 0 --sign-hiding 1 --cb-qp-offset -12 --cr-qp-offset -7 --beta-offset-div2 6 --tc-offset-div2 6"
    "full-q51-sdh|--qp 51 --sign-hiding 1 --cb-qp-offset 12 --cr-qp-offset 9 --beta-offset-div2 -6 --tc-offset-div2 -6 --qp-spread 2"
    "full-q22-slices-nolf|--qp 22 --slice-ctus 3 --deblock-disable 1 --sao-luma 0 --sao-chroma 0"
    "full-q37-qg2-offsets|--qp 37 --qg-depth 2 --cb-qp-offset 4 --cr-qp-offset -3 --beta-offset-div2 3 --tc-offset-div2 -2 --transform-skip 1 --qp-spread 5"
    "rough-q51-slices|--rough-only 1 --qp 51 --slice-ctus 1 --sign-hiding 1"
    "full-q27-cand2-spread|--qp 27 --rdo-candidates 2 --quant-offset 85 --qg-depth 1 --qp-spread 3"
    "full-q17-cand4|--qp 17 --rdo-candidates 4 --sao-chroma 0 --sign-hiding 1"
    "rc-two-pass-q32|--rc-enable 1 --two-pass 64 --qp 32 --qg-depth 1 --target-bits 30000 --cap-bits 40000"
    "rc-one-pass-q27|--rc-enable 1 --qp 27 --qg-depth 2 --slice-ctus 3 --target-bits 60000"
    "same-depth-q27-spread|--qp 27 --same-depth 1 --mpm-candidates 1 --qg-depth 1 --qp-spread 3"
    "same-depth-q37-chroma|--qp 37 --same-depth 1 --split-chroma 1 --mpm-candidates 3 --drop64 1 --rdo-candidates 4 --transform-skip 1 --ts-trial 2 --sign-hiding 1"
    "exact64-q27-chroma|--qp 27 --exact64 1 --split-chroma 2 --rough-weight 8 --decided-refs 4 --qg-depth 1 --qp-spread 3"
    "decided-q32-chroma|--qp 32 --decided-refs 3 --split-chroma 3 --mpm-candidates 1 --exact64 1"
    "below-left-q22-mpm|--qp 22 --decided-refs 3 --decided-top 3 --source-below-left 1 --mpm-candidates 1 --mpm-skip64 1 --qg-depth 2 --qp-spread 2"
    "work-limit-q22-ts|--qp 22 --same-depth 1 --work-limit 1 --transform-skip 1 --ts-trial 1 --qg-depth 2 --qp-spread 4"
    "exhaustive-q27|--exhaustive 1 --qp 27 --qg-depth 1 --qp-spread 2 --slice-ctus 2"
    "exhaustive-limited-q37|--exhaustive 2 --qp 37 --sign-hiding 1 --deblock-disable 1"
    "exhaustive-ladder-q32|--exhaustive 2 --mpm-candidates 3 --search-same-depth 1 --search-snapshot 1 --qp 32 --qg-depth 1 --qp-spread 2 --transform-skip 1"
    "sao-pattern-q37-slices|--rough-only 1 --qp 37 --sao-pattern 1 --slice-ctus 4 --qg-depth 1 --qp-spread 3"
    "sao-pattern-q22-luma|--qp 22 --sao-pattern 4 --sao-chroma 0 --deblock-disable 1"
    "sao-pattern-q27-chroma|--rough-only 1 --qp 27 --sao-pattern 7 --sao-luma 0 --cb-qp-offset 5"
    "allowances-q0-qg2|--qp 0 --bit-allowance 1 --coder-allowance 1 --qg-depth 2 --qp-spread 4 --sign-hiding 1 --transform-skip 1 --ts-trial 2"
    "allowances-cap-slices|--rc-enable 1 --two-pass 64 --qp 22 --bit-allowance 1 --coder-allowance 1 --target-bits 16000 --cap-bits 18000 --slice-ctus 5"
    "segments-q32|--qp 32 --slice-bytes 900 --slice-ctus 5"
    "segments-q22-rc|--qp 22 --slice-bytes 400 --rc-enable 1 --two-pass 64 --target-bits 40000 --qg-depth 1"
    "rough-lists-q27|--qp 27 --rough-bits 137 --rough-hadamard 3 --rough-unfiltered 1 --rough-planar 1 --rough-spread 1 --mpm-fill 1 --transform-skip 1 --ts-trial 1 --ts-choice 2 --qg-depth 1 --qp-spread 3"
    "decision-bias-q32-ts|--qp 32 --mpm-fill 2 --split-bias 16 --nxn-bias -16 --decision-lambda 20 --split-chroma 4 --transform-skip 1 --ts-trial 1 --ts-choice 1"
    "ts-choice-q22|--qp 22 --transform-skip 1 --ts-trial 1 --ts-choice 3 --rough-hadamard 5 --work-limit 1"
)

list="$work/cases.txt"
: >"$list"
for picture in $pictures; do
    stem=$(basename "$picture" .yuv)
    size=$(echo "$stem" | cut -d_ -f2)
    format=$(echo "$stem" | cut -d_ -f3)
    width=${size%x*}
    height=${size#*x}
    for config in "${configs[@]}"; do
        # The wide picture takes four times as long, so it runs a subset
        case "$width:${config%%|*}" in
            4096:full-q32 | 4096:full-q0-sdh | 4096:rough-q51-slices | 4096:full-q17-cand4 | \
                4096:same-depth-q27-spread) ;;
            4096:*) continue ;;
        esac
        # The exhaustive search is slow, so it runs on the small pictures only
        case "$width:${config%%|*}" in
            64:exhaustive* | 72:exhaustive* | 100:exhaustive*) ;;
            *:exhaustive*) continue ;;
        esac
        name="${stem}_${config%%|*}"
        echo "$name $picture $format $width $height ${config#*|}" >>"$list"
    done
done

results="$work/results.txt"
xargs -P "$jobs" -L 1 "$0" --one "$model" "$work" <"$list" >"$results"

# Library entry: repeated and concurrent encodes in one process
library="$(dirname "$model")/test_library"
expected_library=8
if [ -x "$library" ]; then
    "$library" | grep -E '^(PASS|FAIL) ' >>"$results"
fi

grep '^FAIL' "$results" | sort
passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
expected=$(($(wc -l <"$list") + expected_library))
if [ $((passed + failed)) -ne "$expected" ]; then
    failed=$((expected - passed))
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
