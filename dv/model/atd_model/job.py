from dataclasses import dataclass, replace


@dataclass
class Params:
    num_engines: int = 8
    window_len: int = 32
    llr_width: int = 8
    max_block_len: int = 16384


@dataclass
class Job:
    block_len: int
    terminated: bool = True
    g0: int = 0b10011
    g1: int = 0b11101
    table_sel: int = 0
    iter_cap: int = 6
    algorithm: int = 0
    ext_scale: int = 16
    rescale: int = 0
    soft_en: bool = False
    stab_en: bool = False
    crc_en: bool = False
    crc_degree: int = 24
    punct_period: int = 1
    punct_mask: int = 0b111
    crc_poly: int = 0
    crc_init: int = 0
    tag: int = 0

    def desc_words(self) -> list[int]:
        desc0 = (
            (self.block_len & 0x7FFF)
            | (int(bool(self.terminated)) << 15)
            | ((self.g0 & 0x1F) << 16)
            | ((self.g1 & 0x1F) << 21)
            | ((self.table_sel & 1) << 26)
            | ((self.iter_cap & 0xF) << 27)
            | ((self.algorithm & 1) << 31)
        )
        desc1 = (
            (self.ext_scale & 0x1F)
            | ((self.rescale & 0x7) << 5)
            | (int(bool(self.soft_en)) << 8)
            | (int(bool(self.stab_en)) << 9)
            | (int(bool(self.crc_en)) << 10)
            | ((self.crc_degree & 0x3F) << 11)
            | (((self.punct_period - 1) & 0xF) << 17)
            | ((self.tag & 0xFF) << 24)
        )
        desc2 = self.punct_mask & 0xFFFFFFFF
        desc3 = (self.punct_mask >> 32) & 0xFFFF
        return [desc0, desc1, desc2, desc3, self.crc_poly & 0xFFFFFFFF, self.crc_init & 0xFFFFFFFF]

    @staticmethod
    def from_words(words) -> "Job":
        desc0, desc1, desc2, desc3, desc4, desc5 = (int(word) & 0xFFFFFFFF for word in words)
        rescale = (desc1 >> 5) & 0x7
        return Job(
            block_len=desc0 & 0x7FFF,
            terminated=bool((desc0 >> 15) & 1),
            g0=(desc0 >> 16) & 0x1F,
            g1=(desc0 >> 21) & 0x1F,
            table_sel=(desc0 >> 26) & 1,
            iter_cap=(desc0 >> 27) & 0xF,
            algorithm=(desc0 >> 31) & 1,
            ext_scale=desc1 & 0x1F,
            rescale=rescale - 8 if rescale & 4 else rescale,
            soft_en=bool((desc1 >> 8) & 1),
            stab_en=bool((desc1 >> 9) & 1),
            crc_en=bool((desc1 >> 10) & 1),
            crc_degree=(desc1 >> 11) & 0x3F,
            punct_period=((desc1 >> 17) & 0xF) + 1,
            punct_mask=desc2 | ((desc3 & 0xFFFF) << 32),
            crc_poly=desc4,
            crc_init=desc5,
            tag=(desc1 >> 24) & 0xFF,
        )

    def as_seen(self) -> "Job":
        return Job.from_words(self.desc_words())

    def replace(self, **changes) -> "Job":
        return replace(self, **changes)


def config_error(job: Job, params: Params) -> bool:
    job = job.as_seen()
    keeps = job.punct_mask & ((1 << (3 * job.punct_period)) - 1)
    return (
        not 40 <= job.block_len <= params.max_block_len
        or (job.g0 & 0b10001) != 0b10001
        or keeps == 0
        or not 1 <= job.ext_scale <= 16
        or job.iter_cap == 0
        or job.rescale == -4
        or (job.crc_en and not 8 <= job.crc_degree <= 32)
    )


@dataclass
class Status:
    tag: int
    result: int
    length_error: bool = False
    halves: int = 0
    crc_pass: bool = False
    saturated: int = 0
    erased: int = 0

    CONVERGED = 0
    CAP = 1
    ABORTED = 2
    CONFIG_ERROR = 3
    TABLE_ERROR = 4

    @property
    def converged(self) -> bool:
        return self.result == Status.CONVERGED

    def words(self) -> tuple[int, int]:
        cpl0 = (
            (self.tag & 0xFF)
            | ((self.result & 0x7) << 8)
            | (int(bool(self.length_error)) << 11)
            | ((self.halves & 0x1F) << 12)
            | (int(self.converged) << 17)
            | (int(bool(self.crc_pass)) << 18)
        )
        cpl1 = (self.saturated & 0xFFFF) | ((self.erased & 0xFFFF) << 16)
        return cpl0, cpl1

    @staticmethod
    def from_words(cpl0: int, cpl1: int) -> "Status":
        return Status(
            tag=cpl0 & 0xFF,
            result=(cpl0 >> 8) & 0x7,
            length_error=bool((cpl0 >> 11) & 1),
            halves=(cpl0 >> 12) & 0x1F,
            crc_pass=bool((cpl0 >> 18) & 1),
            saturated=cpl1 & 0xFFFF,
            erased=(cpl1 >> 16) & 0xFFFF,
        )
