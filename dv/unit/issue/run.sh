#!/bin/sh
set -eu
exec make -C "$(cd "$(dirname "$0")" && pwd)" test
