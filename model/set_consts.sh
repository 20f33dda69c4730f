#!/bin/sh
# ============================================================================
# set_consts.sh : size a model by rewriting its constants
# ============================================================================

# usage: set_consts.sh MODEL [NAME=VALUE ...] [DROP=TAG ...]
# DROP=TAG removes the lines whose closing comment names TAG, such as the
# covers that a size cannot reach. An unknown NAME is an error, so that a
# mistyped size never runs silently.

set -eu

model=$1
shift
script=""

for setting in "$@"; do
    name=${setting%%=*}
    value=${setting#*=}
    if [ "$name" = DROP ]; then
        script="$script
/-- \([a-z ]*, \)*$value\(, [a-z ]*\)*\$/d"
        continue
    fi
    if ! grep -q "^  $name *: " "$model"; then
        echo "set_consts.sh: no constant $name in $model" >&2
        exit 1
    fi
    script="$script
s/^\(  $name *: *\)[^;]*;/\1$value;/"
done

sed -e "$script" "$model"
