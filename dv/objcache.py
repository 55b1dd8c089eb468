#!/usr/bin/env python3
"""Compiler launcher that reuses the object of an identical preprocessed source.

The key holds the preprocessed text, the compiler and its code generation options. Without
MAR_OBJCACHE in the environment the compile runs unchanged.
"""
import hashlib
import os
import shutil
import subprocess
import sys
import tempfile

SOURCE_SUFFIXES = (".cpp", ".cc", ".c")
# options that only steer the preprocessor, whose effect the preprocessed text already holds
PREPROCESS_ONLY = ("-I", "-D", "-U", "-iquote", "-isystem")
DEPENDENCY_FLAGS = ("-MMD", "-MD", "-MP")


def run(command):
    return subprocess.run(command).returncode


def split(args):
    """Output, source and the key options of a compile, or None if it is no plain compile."""
    if "-c" not in args or "-x" in args or "-E" in args:
        return None
    output = None
    sources = []
    key = []
    index = 0
    while index < len(args):
        arg = args[index]
        if arg == "-o":
            output = args[index + 1]
            index += 2
            continue
        if arg in ("-MF", "-MT", "-MQ", "-include") or arg in PREPROCESS_ONLY:
            index += 2
            continue
        if arg.endswith(SOURCE_SUFFIXES) and not arg.startswith("-"):
            sources.append(arg)
        elif not arg.startswith(PREPROCESS_ONLY) and arg not in DEPENDENCY_FLAGS:
            key.append(arg)
        index += 1
    if len(sources) != 1:
        return None
    source = sources[0]
    if output is None:
        output = os.path.splitext(os.path.basename(source))[0] + ".o"
    return output, source, key


def preprocess_command(compiler, args, output):
    """The compile turned into a preprocessor run that writes the dependency file as well."""
    command = [compiler]
    index = 0
    while index < len(args):
        arg = args[index]
        if arg == "-c":
            index += 1
            continue
        if arg == "-o":
            index += 2
            continue
        # a precompiled header is read as its text, which exists beside it
        if arg == "-include" and index + 1 < len(args):
            header = args[index + 1]
            if not os.path.exists(header) and os.path.exists(os.path.splitext(header)[0]):
                header = os.path.splitext(header)[0]
            command += [arg, header]
            index += 2
            continue
        command.append(arg)
        index += 1
    if any(flag in args for flag in ("-MMD", "-MD")) and "-MF" not in args:
        command += ["-MF", os.path.splitext(output)[0] + ".d", "-MT", output]
    return command + ["-E", "-P"]


def main():
    command = sys.argv[1:]
    cache = os.environ.get("MAR_OBJCACHE")
    parts = split(command[1:]) if cache and command else None
    if parts is None:
        return run(command)
    output, source, key_options = parts

    compiler = shutil.which(command[0]) or command[0]
    digest = hashlib.sha256()
    status = os.stat(compiler)
    digest.update(f"{os.path.realpath(compiler)} {status.st_size} {status.st_mtime_ns}\n".encode())
    digest.update(("\0".join(key_options) + "\n").encode())
    preprocessed = subprocess.run(preprocess_command(command[0], command[1:], output),
                                  stdout=subprocess.PIPE)
    if preprocessed.returncode != 0:
        return run(command)
    digest.update(preprocessed.stdout)
    name = digest.hexdigest()
    stored = os.path.join(cache, name[:2], name + ".o")

    if os.path.exists(stored):
        shutil.copyfile(stored, output)
        return 0

    code = run(command)
    # a cache that cannot be written only costs the next build its hit
    if code == 0 and os.path.exists(output):
        try:
            os.makedirs(os.path.dirname(stored), exist_ok=True)
            handle, temporary = tempfile.mkstemp(dir=os.path.dirname(stored), suffix=".tmp")
            os.close(handle)
            shutil.copyfile(output, temporary)
            os.replace(temporary, stored)
        except OSError:
            pass
    return code


if __name__ == "__main__":
    sys.exit(main())
