// Loads followed by dependent operations at distances 0 to 3
#include "mln_test.h"

// load, then distance independent ops, then a consumer on rs1 and one on rs2
.macro load_use load, base, offset, distance, sum, diff, code
    \load   a0, \offset(\base)
    .rept   \distance
    addi    a7, a7, 1
    .endr
    add     a1, a0, s3
    sub     a2, s3, a0
    li      t0, \sum
    mln_check_reg a1, t0, \code
    li      t0, \diff
    mln_check_reg a2, t0, \code
.endm

// load, then distance independent ops, then a branch on the loaded value
.macro load_branch load, base, offset, distance, taken, code
    \load   a0, \offset(\base)
    .rept   \distance
    addi    a7, a7, 1
    .endr
    bltz    a0, 1f
    .if \taken
    mln_fail \code
    .endif
    j       2f
1:
    .if !\taken
    mln_fail \code
    .endif
2:
.endm

    .text
    .globl main
main:
    la      s0, warm
    la      s1, cold
    li      s3, -29
    li      a7, 0

    // bring the warm table into the cache
    ld      zero, 0(s0)
    ld      zero, 64(s0)

    // warm data, every load kind at every distance
    load_use lb, s0, 7, 0, 0xffffffffffffffd5, 0xfffffffffffffff1, 1
    load_use lb, s0, 16, 1, 0x33, 0xffffffffffffff93, 2
    load_use lb, s0, 113, 2, 0x5f, 0xffffffffffffff67, 3
    load_use lb, s0, 83, 3, 0xfffffffffffffff4, 0xffffffffffffffd2, 4
    load_use lbu, s0, 51, 0, 0xfffffffffffffff1, 0xffffffffffffffd5, 5
    load_use lbu, s0, 70, 1, 0xffffffffffffffe3, 0xffffffffffffffe3, 6
    load_use lbu, s0, 115, 2, 0x2, 0xffffffffffffffc4, 7
    load_use lbu, s0, 122, 3, 0x9, 0xffffffffffffffbd, 8
    load_use lh, s0, 62, 0, 0x36d9, 0xffffffffffffc8ed, 9
    load_use lh, s0, 66, 1, 0x97c, 0xfffffffffffff64a, 10
    load_use lh, s0, 50, 2, 0xebc, 0xfffffffffffff10a, 11
    load_use lh, s0, 114, 3, 0x1f94, 0xffffffffffffe032, 12
    load_use lhu, s0, 34, 0, 0x8912, 0xffffffffffff76b4, 13
    load_use lhu, s0, 106, 1, 0xd38f, 0xffffffffffff2c37, 14
    load_use lhu, s0, 30, 2, 0xd222, 0xffffffffffff2da4, 15
    load_use lhu, s0, 100, 3, 0xdd99, 0xffffffffffff222d, 16
    load_use lw, s0, 112, 0, 0x1fb17c06, 0xffffffffe04e83c0, 17
    load_use lw, s0, 80, 1, 0x11e20b72, 0xffffffffee1df454, 18
    load_use lw, s0, 16, 2, 0xffffffffa6a3a433, 0x595c5b93, 19
    load_use lw, s0, 60, 3, 0x36f675af, 0xffffffffc9098a17, 20
    load_use lwu, s0, 108, 0, 0x90c192b2, 0xffffffff6f3e6d14, 21
    load_use lwu, s0, 16, 1, 0xa6a3a433, 0xffffffff595c5b93, 22
    load_use lwu, s0, 52, 2, 0xe8e25d77, 0xffffffff171da24f, 23
    load_use lwu, s0, 76, 3, 0x6b0d547e, 0xffffffff94f2ab48, 24
    load_use ld, s0, 24, 0, 0xd23f0824128b2f16, 0x2dc0f7dbed74d0b0, 25
    load_use ld, s0, 32, 1, 0x1818e811892f900e, 0xe7e717ee76d06fb8, 26
    load_use ld, s0, 88, 2, 0x8d116ece1738f7bc, 0x72ee9131e8c7080a, 27
    load_use ld, s0, 32, 3, 0x1818e811892f900e, 0xe7e717ee76d06fb8, 28
    // cold data, every load kind at every distance
    load_use lb, s1, 32, 0, 0xffffffffffffffaf, 0x17, 29
    load_use lb, s1, 81, 1, 0xffffffffffffff8d, 0x39, 30
    load_use lb, s1, 187, 2, 0xffffffffffffff78, 0x4e, 31
    load_use lb, s1, 220, 3, 0x3, 0xffffffffffffffc3, 32
    load_use lbu, s1, 268, 0, 0xdf, 0xfffffffffffffee7, 33
    load_use lbu, s1, 370, 1, 0xe1, 0xfffffffffffffee5, 34
    load_use lbu, s1, 446, 2, 0x25, 0xffffffffffffffa1, 35
    load_use lbu, s1, 468, 3, 0x53, 0xffffffffffffff73, 36
    load_use lh, s1, 540, 0, 0x237c, 0xffffffffffffdc4a, 37
    load_use lh, s1, 596, 1, 0xfffffffffffff702, 0x8c4, 38
    load_use lh, s1, 694, 2, 0x2f9, 0xfffffffffffffccd, 39
    load_use lh, s1, 754, 3, 0xfffffffffffff3e1, 0xbe5, 40
    load_use lhu, s1, 810, 0, 0xc78f, 0xffffffffffff3837, 41
    load_use lhu, s1, 884, 1, 0xec14, 0xffffffffffff13b2, 42
    load_use lhu, s1, 920, 2, 0x4c62, 0xffffffffffffb364, 43
    load_use lhu, s1, 1004, 3, 0xcea6, 0xffffffffffff3120, 44
    load_use lw, s1, 1064, 0, 0xffffffffc3c71b7d, 0x3c38e449, 45
    load_use lw, s1, 1096, 1, 0xfffffffff373ca36, 0xc8c3590, 46
    load_use lw, s1, 1196, 2, 0x3908f20a, 0xffffffffc6f70dbc, 47
    load_use lw, s1, 1216, 3, 0x5464eca5, 0xffffffffab9b1321, 48
    load_use lwu, s1, 1320, 0, 0xc787f91e, 0xffffffff387806a8, 49
    load_use lwu, s1, 1400, 1, 0x3a12915f, 0xffffffffc5ed6e67, 50
    load_use lwu, s1, 1464, 2, 0xccb573bc, 0xffffffff334a8c0a, 51
    load_use lwu, s1, 1472, 3, 0x15b48ace, 0xffffffffea4b74f8, 52
    load_use ld, s1, 1584, 0, 0x28aaca51b98c67a5, 0xd75535ae46739821, 53
    load_use ld, s1, 1640, 1, 0x988af3fbd39630b9, 0x67750c042c69cf0d, 54
    load_use ld, s1, 1696, 2, 0xb9f3635cf88cc20e, 0x460c9ca307733db8, 55
    load_use ld, s1, 1736, 3, 0x31dec4f4df2a8b5c, 0xce213b0b20d5746a, 56

    // branches on loaded values
    load_branch ld, s0, 24, 0, 1, 57
    load_branch lw, s0, 40, 0, 1, 58
    load_branch lw, s0, 48, 0, 0, 59
    load_branch ld, s0, 24, 1, 1, 60
    load_branch lw, s0, 40, 1, 1, 61
    load_branch lw, s0, 48, 1, 0, 62
    load_branch ld, s0, 24, 2, 1, 63
    load_branch lw, s0, 40, 2, 1, 64
    load_branch lw, s0, 48, 2, 0, 65
    load_branch ld, s0, 24, 3, 1, 66
    load_branch lw, s0, 40, 3, 1, 67
    load_branch lw, s0, 48, 3, 0, 68

    // a chain of loads, each address taken from the load before
    la      a0, chase
    ld      a0, 0(a0)
    ld      a0, 0(a0)
    ld      a0, 0(a0)
    ld      a0, 8(a0)
    la      t0, chase
    mln_check_reg a0, t0, 69

    // a loaded value stored at once, then read back
    ld      a0, 0(s0)
    sd      a0, 8(s1)
    ld      a1, 8(s1)
    mln_check_reg a0, a1, 70
    mln_check a7, 102, 71
    mln_pass

    .data
    .balign 64
warm:
    .dword  0xf2a74de452e6b438
    .dword  0x6513270e269e0d37
    .dword  0xc5c7fd0a6a3a450
    .dword  0xd23f0824128b2f33
    .dword  0x1818e811892f902b
    .dword  0x9531985ddd9dc9f8
    .dword  0xe8e25d940ed90475
    .dword  0x36f675cc81e74ef5
    .dword  0x1600a35a099950d8
    .dword  0x6b0d549b6f03675a
    .dword  0x3d9c172411e20b8f
    .dword  0x8d116ece1738f7d9
    .dword  0xf21ddb66cad4a26
    .dword  0x90c192cfd3ac94af
    .dword  0xf28c105d1fb17c23
    .dword  0xa170b33839263059
chase:
    .dword  chase + 8
    .dword  chase + 16
    .dword  chase + 24
    .dword  0
    .dword  chase
    .balign 64
cold:
    .dword  0x953f48f1a09ff6b5
    .dword  0xfd630f1f29d0da9
    .dword  0x95e68af593bd04cf
    .dword  0x8cb1e29c658cda14
    .dword  0x3898d190f9ebdacc
    .dword  0x8e81973e8becd7b0
    .dword  0x2217beaddbc496cb
    .dword  0xeb4cb2424a23d596
    .dword  0x8a6a63ec24ede6a4
    .dword  0x922766589e27a1c0
    .dword  0x8f6d85584ef8aa38
    .dword  0xae97ba94d0eda82f
    .dword  0x1a61dbe22e44958b
    .dword  0x923a736994e3bf91
    .dword  0x3018d0c5a38fd547
    .dword  0x98f135d25f557203
    .dword  0xb64ce4228c38fb29
    .dword  0x907a70c39012f037
    .dword  0x9e77e9b10f4205b4
    .dword  0xff15052434b9b5df
    .dword  0x881ed162ae2eb154
    .dword  0xc6f87718ed76b07e
    .dword  0x7731af10506bf2ef
    .dword  0xec66a78795e761d1
    .dword  0x5c90a9587403e430
    .dword  0x3f98e277ccbd87ad
    .dword  0x2e05b19acb5c7427
    .dword  0xc7a2ea20b2f14c94
    .dword  0x14f4733f3e7d9bfb
    .dword  0x4cdd2055930d6eaf
    .dword  0x7ebff20686734721
    .dword  0xd7ee05cde00902c7
    .dword  0x72e6cc3ababced20
    .dword  0x9be4bcfcc9b64a08
    .dword  0x12bdcacefaecbd38
    .dword  0x830e07bc1e398f10
    .dword  0x2a3af4d46b0a98e8
    .dword  0x5790f82ec1d3fcff
    .dword  0xeeeacbe226e87555
    .dword  0xebf46c697d2caf82
    .dword  0xf646e1f40a09fc97
    .dword  0x13deef86ab1031d0
    .dword  0x8ede8d7ac3baea9e
    .dword  0xca02135e92b1d3f2
    .dword  0xd17f9acae01fd057
    .dword  0x57124242d051c1cc
    .dword  0x59a5ca7bb1fee08f
    .dword  0xff26144b98289fcd
    .dword  0xcc011cdd9474831b
    .dword  0x119a72d1f4c9df6a
    .dword  0x17f5e837d70820fe
    .dword  0xc51abd81f1d69ed6
    .dword  0xb2715945795e8229
    .dword  0x10a3d6b2aa05e11a
    .dword  0xbb2dc20f0f88080b
    .dword  0xcf426dcbb394fb36
    .dword  0x93f448b3a5aabc81
    .dword  0xae658f33fe3b890b
    .dword  0x72158370d269a9a5
    .dword  0xb774eb5248db40af
    .dword  0xe315128862c3ba4f
    .dword  0x58d5563dab2cd31e
    .dword  0xf0ced83505c6af07
    .dword  0xdaffb2297631a992
    .dword  0x9c6539382b05b7e6
    .dword  0x7e62aa0a9df9fd78
    .dword  0x37dcf6fb0f17a300
    .dword  0xc9952399c4aaeac1
    .dword  0xbd0561e6211cf0cf
    .dword  0x65dc9f50bf63af83
    .dword  0xeab4f7d26415479c
    .dword  0xff1b103cdf1582b0
    .dword  0x2a96fb1a14a0f9e7
    .dword  0x66d22876f2fdf202
    .dword  0x4720f71f8ca81811
    .dword  0xa30d977ee2257159
    .dword  0x6e36aab0d1bcd2d9
    .dword  0x8cdb305fdd2e1609
    .dword  0xb4d6ea3a47469a4d
    .dword  0xfc891b4a6a50df4d
    .dword  0xaec6f0245bd8ed40
    .dword  0x616499c9e25a7605
    .dword  0x3b1287fff52ddf5d
    .dword  0x953e7c2a26a2c0bd
    .dword  0x26bb7dbd2d1c9af0
    .dword  0xa8948c89bb618676
    .dword  0x316909e3bbbe9ea
    .dword  0xd4c28c2e7c26847f
    .dword  0x2eae05cf96d0cc5f
    .dword  0x482c9cbcc3435cc5
    .dword  0x254b8c4e010c4759
    .dword  0x88daf4016b4013ef
    .dword  0x9c1caaf75e87e6ed
    .dword  0x519088f590fbbd11
    .dword  0x2020b626f3fe39c0
    .dword  0xdbf4a8b2b0c4312d
    .dword  0xf341e07a83f7bf16
    .dword  0xa7abe1c29e1a8ef4
    .dword  0xbd628881ad1b72db
    .dword  0xf4e69a5d0dd27a65
    .dword  0xdef88334e647cb8f
    .dword  0xf3aed0b6c7ac1491
    .dword  0xae3aab7fdfe01893
    .dword  0x8f2c6ec8cc4169a3
    .dword  0x65e7e4236472f1a3
    .dword  0x64e50cade6237a04
    .dword  0x7b45945c1a81682c
    .dword  0xe6836886a260cd0b
    .dword  0x30cbc97d0feff928
    .dword  0xfc132d0d913db17d
    .dword  0x70ccec313571810a
    .dword  0x9c2442f9298cb3a5
    .dword  0x99c94309570dc195
    .dword  0x1a358ca08d75985d
    .dword  0x9118bb16000f49c8
    .dword  0x895fd7b326b94c7f
    .dword  0xf2ee4e4519f9919c
    .dword  0x9d1de2a0dd158a2f
    .dword  0x1200b39d068739fa
    .dword  0xb53c631cdfd43f37
    .dword  0x6050914a9d33a01c
    .dword  0xa268aa87a607679d
    .dword  0xf4998d7c4093f6de
    .dword  0x9a2ef80f58ee8571
    .dword  0x7961fd925d39d0a8
    .dword  0x1d87cec39f7296ab
    .dword  0x7cf28724d953ee26
    .dword  0xfa529ba3fe3bfada
    .dword  0x7afb2c68774b95d7
    .dword  0x4fd58dbefbdc968b
    .dword  0x24e4e25a15fc899e
    .dword  0xbfeaa1551a28f7b3
    .dword  0xbd87a86557b6fb7e
    .dword  0x7a86f7a2c3c71b9a
    .dword  0xb12aa1f6d42fddbb
    .dword  0x842e7fc229540a6e
    .dword  0x3488f87605e999f3
    .dword  0xf3b7a50df373ca53
    .dword  0x5c9bcf35873be078
    .dword  0xb0a844e52587be6b
    .dword  0xea0575438b0dd90b
    .dword  0xc215a82a86ec41ad
    .dword  0x4c4f9b0687322e25
    .dword  0xa49636a2fa7f0eab
    .dword  0x174c77a2dd02de92
    .dword  0xd86f40f6b239f3c7
    .dword  0x84b5a81842d87208
    .dword  0xe883a1d45de00997
    .dword  0x5b0ee76f2ac3c446
    .dword  0x3908f227c59db916
    .dword  0x8aa4a48c8857f9a4
    .dword  0x80b0c08bc7702420
    .dword  0xa2eddbbd5464ecc2
    .dword  0x9cfc8652b9194242
    .dword  0xc9d488b1cfbf3360
    .dword  0xc2216b02fc241d0b
    .dword  0x31f51707da45e18a
    .dword  0x3d4882a5ce5b2a92
    .dword  0x6693c036d17e4497
    .dword  0xcda6c6fdbd685167
    .dword  0x332dd3313a0b9965
    .dword  0x7e26f36a8483f8b8
    .dword  0xbb2393f55b06258e
    .dword  0xfd56a926076b3e36
    .dword  0xca44eb860726e25c
    .dword  0x78e4b98dc787f93b
    .dword  0x3192b70442594052
    .dword  0x9aea6429b1491e24
    .dword  0x5822cb77f4deac08
    .dword  0xcefe2a1ff27d8349
    .dword  0xb91ee9e5efe09f07
    .dword  0xd97a1ecffcf00fec
    .dword  0xf979d04af47aebdd
    .dword  0x149e259bdd58c705
    .dword  0x1a26f88938703800
    .dword  0xf85729763a12917c
    .dword  0x5675f6ad325bd5dd
    .dword  0x7b8f2ab5b451d013
    .dword  0xfc39c7249fc2d0a1
    .dword  0x9c3a23cde67a9b75
    .dword  0x7d1034d726c86b
    .dword  0xe8c14743fabec539
    .dword  0x5810d60ea72991b9
    .dword  0xa4a45effccb573d9
    .dword  0xd5ab8b4d15b48aeb
    .dword  0x1eb20109a91c2439
    .dword  0x63779407e8e72789
    .dword  0xb6246771c8450070
    .dword  0x330698a1c009b492
    .dword  0xe39639befa605a91
    .dword  0x6f15b6ad2db3997f
    .dword  0xa2c68e45ca04c79f
    .dword  0x16353d03551fd8f9
    .dword  0xf237e45acd02c5e1
    .dword  0xb8c9817af8be8831
    .dword  0xf691b06f6555abfe
    .dword  0xbe4c5ce666c1c94e
    .dword  0x15bd448ff26149ed
    .dword  0x28aaca51b98c67c2
    .dword  0xfe3c9c8f2b855c1f
    .dword  0x70d710920859634
    .dword  0x973f7986a6b1cffc
    .dword  0x7721ee9ee7a46309
    .dword  0xa7e6529bce76e9f4
    .dword  0x9c9011ef256badf9
    .dword  0x988af3fbd39630d6
    .dword  0x796ff4adfaf55496
    .dword  0xeffddeeaa842bc19
    .dword  0x27e9e06f59b4ce92
    .dword  0x8c5c715f8c74fc1e
    .dword  0x57ac0b22188287e
    .dword  0xcca2a92b03a56cc1
    .dword  0xb9f3635cf88cc22b
    .dword  0x1a4f44f9a6511445
    .dword  0xbfdefc1586ce03f9
    .dword  0xa3a5ef88ef02090b
    .dword  0xfc8e80b36f0ea289
    .dword  0x31dec4f4df2a8b79
    .dword  0xdfb8dc0dd37ee915
    .dword  0x872a98d23606defc
    .dword  0x3678bc8d4078bf0a
    .dword  0x804c25d6caffdcd1
    .dword  0xc38084a03d93fd4c
    .dword  0xd37409029620bf0d
    .dword  0x8b5ab3ee4265bb31
    .dword  0xd58dcdb4eb446806
    .dword  0xf97f044218e0b7b
    .dword  0xbd6b881ae8f6e0bd
    .dword  0xe5cfedfa5a9196f0
    .dword  0xa997f351f54a09cd
    .dword  0xd0a6ec179556585e
    .dword  0x844a7034e77ffe48
    .dword  0xd3bf6d016baecb5b
    .dword  0xe0cfab4ceaefc4d2
    .dword  0x2179b37d806c10b5
    .dword  0xa6debfdb8825ae56
    .dword  0x82b3359986048719
    .dword  0xdf70301784c9d78d
    .dword  0xc6c99b9270ac06ac
    .dword  0x9bca3cb72ee0289d
    .dword  0xc6aa7d550101b811
    .dword  0x265974a7cc966f46
    .dword  0x243db5702c1eea1f
    .dword  0x9e7d6b377936d536
    .dword  0x1ece615db9a6c42e
    .dword  0xfcf31ca8e752fdf
    .dword  0xaeadc4b0537390e5
    .dword  0x87ddaeb784b28054
    .dword  0x7b8444d18e31f041
    .dword  0xc6c80e2bc8c614b2
    .dword  0xe21bb7ca1b29fc99
    .dword  0x8e8bec948f6f915f
    .dword  0x30f970583f9dd2f9
    .dword  0xacd8be1c6e40990
    .dword  0x1905d591c5b2e75a
    .dword  0xf3c1cd2c81f98b52
