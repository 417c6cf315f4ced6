import re
from pathlib import Path

# Words the layout report adds to a pass, by the job's golden_x. A pass with x free needs none.
X_QUALIFIERS = {"free": "", "dont_care": "golden_x: dont_care"}


def x_qualifier(job_file):
    """The words for the job's golden_x, or None where the job has no single setting known here."""
    job_file = Path(job_file)
    text = job_file.read_text() if job_file.is_file() else ""
    settings = re.findall(r"^golden_x:\s*(\S+)\s*$", text, re.M)
    return X_QUALIFIERS.get(settings[0]) if len(settings) == 1 else None
