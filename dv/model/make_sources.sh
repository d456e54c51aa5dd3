#!/bin/sh
# Source pictures for the model tests, made by ffmpeg's lavfi sources
set -e
out=${1:-build/cases}
command -v ffmpeg >/dev/null || { echo "make_sources: ffmpeg not found" >&2; exit 1; }
mkdir -p "$out"

noise="geq=lum='random(1)*1023':cb='random(2)*1023':cr='mod(random(2)*7919\,1)*1023'"

make_picture() {
    generator=$1 size=$2 format=$3 frames=$4
    file="$out/${generator}_${size}_${format}.yuv"
    [ -s "$file" ] && return 0
    case $generator in
        noise) input="nullsrc=s=$size,format=yuv420p10le,$noise" ;;
        *) input="$generator=size=$size" ;;
    esac
    case $format in
        nv12) pixel=nv12 ;;
        p010) pixel=p010le ;;
    esac
    ffmpeg -loglevel error -y -f lavfi -i "$input" -frames:v "$frames" -pix_fmt $pixel \
        -f rawvideo "$file.part"
    mv "$file.part" "$file"
}

# Sizes that are not multiples of 8 or 64, one CTU wide, one CTU high
for size in 64x64 72x40 100x58 200x120 64x200 416x56 416x240; do
    for generator in testsrc2 mandelbrot noise; do
        for format in nv12 p010; do
            frames=1
            [ "$size" = 416x240 ] && [ $generator = testsrc2 ] && frames=2
            make_picture $generator $size $format $frames
        done
    done
done
for format in nv12 p010; do
    make_picture testsrc2 4096x128 $format 1
    make_picture noise 4096x128 $format 1
done
# Two partial CTUs side by side
for format in nv12 p010; do
    make_picture mandelbrot 76x52 $format 1
done
