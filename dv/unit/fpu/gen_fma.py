#!/usr/bin/env python3
import argparse

import fpu_ref as ref


def single(rng, rm, neg_prod, neg_add, no_add, form):
    a, b, c = ref.operands(ref.F32, rng)
    if form == "add":
        b = ref.F32.one
    return a, b, c, ref.fma(ref.F32, rm, a, b, c, neg_prod, neg_add, no_add)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--fp64", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = ref.make_rng(args.seed)
    with open(args.out, "w") as out:
        for n in range(args.count):
            rm = n % 5
            fp64 = args.fp64 and rng.randrange(2)
            neg_prod = rng.randrange(2)
            neg_add = rng.randrange(2)
            form = rng.choice(["fma", "fma", "add", "mul"])
            no_add = int(form == "mul")
            if fp64:
                a, b, c = ref.operands(ref.F64, rng)
                if form == "add":
                    b = ref.F64.one
                result, flags = ref.fma(ref.F64, rm, a, b, c, neg_prod, neg_add, no_add)
                en = 1
            else:
                en = rng.choice([3, 3, 3, 1, 2]) if args.fp64 else 1
                words = [single(rng, rm, neg_prod, neg_add, no_add, form) for _ in range(2)]
                a = words[0][0] | words[1][0] << 32
                b = words[0][1] | words[1][1] << 32
                c = words[0][2] | words[1][2] << 32
                result = 0
                flags = 0
                for h in range(2):
                    if en >> h & 1:
                        result |= words[h][3][0] << (32 * h)
                        flags |= words[h][3][1]
            out.write(f"{fp64:x} {rm:x} {neg_prod:x} {neg_add:x} {no_add:x} {en:x} "
                      f"{a:016x} {b:016x} {c:016x} {result:016x} {flags:02x}\n")


if __name__ == "__main__":
    main()
